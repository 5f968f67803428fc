wrc_regs.v
wrc_regs_zones.v
