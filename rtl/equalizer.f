wrc_equalizer.v
wrc_equalizer_fir.v
wrc_tentative_slicer.v
wrc_equalizer_error.v
wrc_equalizer_lms.v
