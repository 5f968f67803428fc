-F ram.f
-F regs.f
-F frontend.f
-F timing.f
-F aligner.f
-F equalizer.f
-F framer.f
-F sova.f
-F detector.f
-F noise.f
-F sample_buffer.f
wrc_ext_in.v
wrc_top.v
