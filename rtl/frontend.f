wrc_ta_detector.v
wrc_frontend_loop.v
wrc_frontend.v
