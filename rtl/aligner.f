wrc_aligner.v
