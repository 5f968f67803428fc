checkers/wrc_equalizer_checker.sv
