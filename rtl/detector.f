wrc_llr_out_fifo.v
wrc_llr_out.v
wrc_reassembler.v
wrc_llr_out_replay.v
wrc_window_loader.v
wrc_scheduler.v
wrc_table_pool.v
wrc_detector_bank_lane.v
wrc_detector_bank_replay.v
wrc_detector_bank.v
