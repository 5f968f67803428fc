checkers/wrc_timing_checker.sv
