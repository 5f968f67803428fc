# sign-off of a finished layout: the routed database, the flow's final sdc and the parasitics
# extracted by the final stage, timed at every corner of CORNERS
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set reports $::env(REPORTS_DIR)

foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -group_path_count 1 -digits 1 \
    > $reports/signoff_${corner}_setup.txt
  report_checks -scenes $corner -path_delay min -group_path_count 1 -digits 1 \
    > $reports/signoff_${corner}_hold.txt
  report_checks -scenes $corner -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -format end -digits 1 > $reports/signoff_${corner}_setup_endpoints.txt
  report_checks -scenes $corner -path_delay min -group_path_count 20 -endpoint_path_count 1 \
    -format end -digits 1 > $reports/signoff_${corner}_hold_endpoints.txt
  # the reset's own paths, to show that they are timed after placement
  if { [llength [get_ports -quiet rst_n]] == 0 } {
    foreach check {setup hold} {
      set report [open $reports/signoff_${corner}_reset_${check}.txt w]
      puts $report "no rst_n port"
      close $report
    }
    continue
  }
  report_checks -scenes $corner -from [get_ports rst_n] -path_delay max -group_path_count 1 \
    -digits 1 > $reports/signoff_${corner}_reset_setup.txt
  report_checks -scenes $corner -from [get_ports rst_n] -path_delay min -group_path_count 1 \
    -digits 1 > $reports/signoff_${corner}_reset_hold.txt
}

# ports without a delay, endpoints without a clock and loops
check_setup -verbose > $reports/signoff_check_setup.txt

set block [ord::get_db_block]
set standard_cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isBlock] } {
    incr macros
  } elseif { $type in {CORE CORE_TIEHIGH CORE_TIELOW} } {
    incr standard_cells
  }
}

# one buffer or a few after placement, every reset flop before it
set reset_loads 0
if { [$block findBTerm rst_n] ne "NULL" } {
  set reset_loads [[[$block findBTerm rst_n] getNet] getITermCount]
}

set summary [open $reports/signoff_summary.txt w]
puts $summary "design [$block getName]"
puts $summary "standard cells $standard_cells"
puts $summary "macros $macros"
puts $summary "reset port loads $reset_loads"
puts $summary "routed [design_is_routed -verbose]"
close $summary
