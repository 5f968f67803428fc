checkers/wrc_regs_checker.sv
checkers/wrc_ram_checker.sv
checkers/wrc_regs_cover.sv
checkers/wrc_regs_copy_cover.sv
