yosys -import

# the fake macros are hard blocks in the flow, so they are black boxes here
set macro_args {}
foreach file [lsort [glob -nocomplain rtl/macros/*.v]] {
    lappend macro_args --blackboxed-module [file rootname [file tail $file]] $file
}
read_slang -Irtl -F rtl/wrc_top.f {*}$macro_args --top wrc_top --keep-hierarchy
yosys hierarchy -check -top wrc_top
yosys proc
yosys opt_clean

tee -o $::env(ELAB_DIR)/check.txt check -assert
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
tee -o $::env(ELAB_DIR)/stat.txt stat
