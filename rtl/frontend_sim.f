checkers/wrc_frontend_checker.sv
checkers/wrc_ta_detector_checker.sv
