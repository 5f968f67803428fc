checkers/wrc_sova_engine_checker.sv
checkers/wrc_sova_bm_cover.sv
