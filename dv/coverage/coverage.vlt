`verilator_config
// line and branch points only in the shipped rtl; cover properties stay on everywhere
coverage_off -file "*dv/*"
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*rtl/macros/*"
coverage_off -file "*verilated_std.sv"
