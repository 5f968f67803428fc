-F macros.f
-F regs_sim.f
-F frontend_sim.f
-F timing_sim.f
-F aligner_sim.f
-F equalizer_sim.f
-F framer_sim.f
-F sova_sim.f
-F detector_sim.f
-F noise_sim.f
-F sample_buffer_sim.f
checkers/wrc_top_cover.sv
