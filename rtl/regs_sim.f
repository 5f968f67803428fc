checkers/wrc_regs_checker.sv
checkers/wrc_ram_checker.sv
checkers/wrc_regs_cover.sv
