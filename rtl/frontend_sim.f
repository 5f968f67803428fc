checkers/wrc_frontend_checker.sv
