checkers/wrc_framer_checker.sv
