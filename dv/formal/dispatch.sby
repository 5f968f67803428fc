[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I rtl rtl/wrc_scheduler.v rtl/wrc_detector_bank_replay.v wrc_dispatch_formal.sv --top wrc_dispatch_formal
prep -top wrc_dispatch_formal

[files]
rtl/wrc_scheduler.v ../../rtl/wrc_scheduler.v
rtl/wrc_detector_bank_replay.v ../../rtl/wrc_detector_bank_replay.v
wrc_dispatch_formal.sv
