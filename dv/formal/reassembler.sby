[tasks]
bmc

[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DFORMAL -I rtl rtl/wrc_ram_1r1w.v rtl/wrc_llr_out_fifo.v rtl/wrc_reassembler.v wrc_reassembler_formal.sv --top wrc_reassembler_formal
prep -top wrc_reassembler_formal
flatten
memory_map -formal
techmap t:$shiftx
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/wrc_defs.vh ../../rtl/wrc_defs.vh
rtl/wrc_ram_1r1w.v ../../rtl/wrc_ram_1r1w.v
rtl/wrc_llr_out_fifo.v ../../rtl/wrc_llr_out_fifo.v
rtl/wrc_reassembler.v ../../rtl/wrc_reassembler.v
wrc_reassembler_formal.sv
