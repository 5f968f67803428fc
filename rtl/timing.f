wrc_timing.v
wrc_timing_zps.v
wrc_timing_zps_fit.v
wrc_timing_zps_load.v
wrc_nco.v
wrc_farrow_coef.v
wrc_farrow_lane.v
wrc_timing_dd.v
wrc_timing_loop.v
wrc_timing_sector.v
