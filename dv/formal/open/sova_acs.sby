[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_formal.sv --top wrc_sova_acs_formal
prep -top wrc_sova_acs_formal

[files]
rtl/wrc_sova_acs.v ../../../rtl/wrc_sova_acs.v
wrc_sova_acs_formal.sv
