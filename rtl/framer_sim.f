checkers/wrc_framer_checker.sv
checkers/wrc_framer_cover.sv
