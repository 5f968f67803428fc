[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I rtl rtl/wrc_ram_1r1w.v rtl/wrc_llr_out_fifo.v rtl/wrc_llr_out.v wrc_llr_out_formal.sv --top wrc_llr_out_formal
prep -top wrc_llr_out_formal

[files]
rtl/wrc_defs.vh ../../rtl/wrc_defs.vh
rtl/wrc_ram_1r1w.v ../../rtl/wrc_ram_1r1w.v
rtl/wrc_llr_out_fifo.v ../../rtl/wrc_llr_out_fifo.v
rtl/wrc_llr_out.v ../../rtl/wrc_llr_out.v
wrc_llr_out_formal.sv
