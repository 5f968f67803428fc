set top $::env(SYN_TOP)
set nickname $::env(SYN_NICKNAME)
set results $::env(SYN_WORK)/results/asap7/$nickname/base
set reports $::env(SYN_WORK)/reports/asap7/$nickname/base

# slow corner, standard cells first so that the units are picoseconds
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
# netlists of the black boxes first, from their own runs
foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc [file dirname [info script]]/wrc_top.sdc

# the reset is one unbuffered net with a fanout in the tens of thousands until placement buffers
# it, so its paths are timed after placement and left out here
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -digits 1 \
  > $reports/sta_setup_paths.txt
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 -format end -digits 1 \
  > $reports/sta_setup_endpoints.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -format end -digits 1 \
  > $reports/sta_hold_endpoints.txt

report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -digits 1 > $reports/sta_internal_path.txt

report_worst_slack -max -digits 1 > $reports/sta_summary.txt
report_tns -max -digits 1 >> $reports/sta_summary.txt
report_worst_slack -min -digits 1 >> $reports/sta_summary.txt
