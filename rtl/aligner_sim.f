checkers/wrc_aligner_checker.sv
