[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I rtl rtl/wrc_llr_out_replay.v wrc_llr_out_replay_formal.sv --top wrc_llr_out_replay_formal
prep -top wrc_llr_out_replay_formal

[files]
rtl/wrc_defs.vh ../../rtl/wrc_defs.vh
wrc_llr_out_replay_formal.sv
rtl/wrc_llr_out_replay.v ../../rtl/wrc_llr_out_replay.v
