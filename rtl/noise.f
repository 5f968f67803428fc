wrc_noise_stats_log.v
wrc_noise_stats_bits.v
wrc_noise_stats_update.v
wrc_noise_stats_estimate.v
wrc_noise_stats.v
