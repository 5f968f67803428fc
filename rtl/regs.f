wrc_regs.v
wrc_regs_apb.v
wrc_regs_status.v
wrc_regs_zones.v
