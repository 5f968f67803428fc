checkers/wrc_llr_out_fifo_checker.sv
checkers/wrc_llr_out_checker.sv
checkers/wrc_llr_out_replay_checker.sv
checkers/wrc_detector_bank_replay_checker.sv
checkers/wrc_reassembler_checker.sv
checkers/wrc_window_loader_checker.sv
checkers/wrc_scheduler_checker.sv
checkers/wrc_table_pool_checker.sv
checkers/wrc_detector_bank_lane_checker.sv
checkers/wrc_detector_bank_checker.sv
checkers/wrc_llr_out_cover.sv
checkers/wrc_table_pool_cover.sv
checkers/wrc_window_loader_cover.sv
