wrc_frontend_loop.v
wrc_frontend.v
