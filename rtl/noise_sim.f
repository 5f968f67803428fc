checkers/wrc_noise_stats_checker.sv
