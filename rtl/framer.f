wrc_framer.v
wrc_framer_search.v
wrc_framer_track.v
wrc_framer_output.v
