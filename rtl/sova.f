wrc_sova_tables_rom.v
wrc_sova_tables.v
wrc_sova_bm.v
wrc_sova_acs.v
wrc_sova_survivor.v
wrc_sova_engine.v
