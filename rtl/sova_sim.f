checkers/wrc_sova_engine_checker.sv
