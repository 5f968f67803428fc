checkers/wrc_sample_buffer_checker.sv
checkers/wrc_sample_buffer_slots_checker.sv
checkers/wrc_ext_in_checker.sv
checkers/wrc_sample_buffer_cover.sv
