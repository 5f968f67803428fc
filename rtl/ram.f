wrc_ram_sp.v
wrc_ram_1r1w.v
