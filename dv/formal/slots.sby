[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I rtl wrc_ram_1r1w_open.sv rtl/wrc_sample_buffer_slots.v rtl/wrc_ext_in.v wrc_slots_formal.sv --top wrc_slots_formal
prep -top wrc_slots_formal
flatten
memory_map -formal
techmap t:$shiftx
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/wrc_defs.vh ../../rtl/wrc_defs.vh
wrc_ram_1r1w_open.sv
rtl/wrc_sample_buffer_slots.v ../../rtl/wrc_sample_buffer_slots.v
rtl/wrc_ext_in.v ../../rtl/wrc_ext_in.v
wrc_slots_formal.sv
