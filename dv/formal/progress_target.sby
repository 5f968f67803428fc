[tasks]
bmc

[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I rtl wrc_ram_1r1w_open.sv wrc_sova_engine_open.sv rtl/wrc_scheduler.v rtl/wrc_detector_bank_lane.v wrc_progress_formal.sv --top wrc_progress_formal
prep -top wrc_progress_formal
flatten
memory_map -formal
techmap t:$shiftx
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/wrc_defs.vh ../../rtl/wrc_defs.vh
wrc_ram_1r1w_open.sv
wrc_sova_engine_open.sv
rtl/wrc_scheduler.v ../../rtl/wrc_scheduler.v
rtl/wrc_detector_bank_lane.v ../../rtl/wrc_detector_bank_lane.v
wrc_progress_formal.sv
