# black-box instances keep the parameters of their rtl module, which the netlist readers of
# openroad and opensta reject, so they are dropped. a black box is linked later from the netlist
# of its own synthesis run.
#
# slang also gives every instance its own module, so the lanes of the bank would map four
# engines. a module named in SYN_SHARED_MODULES is read once here instead, with the parameters
# of its instances, and every instance shares it.
set shared_modules [expr { [info exists ::env(SYN_SHARED_MODULES)] ? $::env(SYN_SHARED_MODULES) : {} }]
set rtl_dir [file normalize [file join [file dirname [info script]] .. rtl]]

proc instance_list_from { selection } {
  set listed [string trim [tee -q -s result.string select -list {*}$selection]]
  if { $listed eq "" } {
    return {}
  }
  return [lsearch -all -inline -not -glob [split $listed "\n"] {Warning:*}]
}

proc instance_list { module_name } {
  return [instance_list_from t:$module_name]
}

proc instance_parameter { path name } {
  set index [string first "/" $path]
  set module [string range $path 0 [expr { $index - 1 }]]
  set instance [string range $path [expr { $index + 1 }] end]
  return [rtlil::get_param -uint $module $instance $name]
}

foreach black_box $::env(SYNTH_BLACKBOXES) {
  set instances [instance_list $black_box]
  if { [llength $instances] == 0 } {
    continue
  }

  # parameters on the instances, localparams included
  set dumped [tee -q -s result.string dump t:$black_box]
  set names [lsort -unique [regexp -all -inline -line -- {^\s*parameter \\(\S+)} $dumped]]
  set names [lsearch -all -inline -not -glob $names {*parameter*}]

  if { [lsearch -exact $shared_modules $black_box] >= 0 } {
    # overrides for the declared parameters, which every instance must agree on
    set source [open [file join $rtl_dir $black_box.v] r]
    set declared [regexp -all -inline -- {parameter\s+(\w+)\s*=} [read $source]]
    close $source
    set overrides {}
    foreach {match name} $declared {
      set values {}
      foreach path $instances {
        lappend values [instance_parameter $path $name]
      }
      if { [llength [lsort -unique $values]] != 1 } {
        error "instances of $black_box differ in $name: $values"
      }
      lappend overrides -G "$name=[lindex $values 0]"
    }
    puts "reading $black_box once for [llength $instances] instances: $overrides"

    set include_args {}
    foreach dir $::env(VERILOG_INCLUDE_DIRS) {
      lappend include_args -I$dir
    }
    delete =$black_box
    read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $black_box \
      {*}$include_args {*}$overrides {*}$::env(VERILOG_FILES)
    setattr -unset init
  } else {
    puts "black box $black_box: [llength $instances] instances"
  }

  # keep_hierarchy -min_cost has no size for a black box, and a kept module is not costed
  setattr -mod -set keep_hierarchy 1 =$black_box

  set unset_args {}
  foreach name $names {
    lappend unset_args -unset $name
  }
  if { [llength $unset_args] > 0 } {
    setparam {*}$unset_args t:$black_box
  }
}

hierarchy -check -top $::env(DESIGN_NAME)

# a layout run of a parent's own logic (make pnr) cuts out the units of PNR_CUT, which are laid out
# in runs of their own. each instance is removed and its pins become ports of the top, so they carry
# the sdc's port delays like the ports of every other run. a unit's clock and reset pins are driven
# straight from the top's clk and rst_n ports and are not made ports.
set top $::env(DESIGN_NAME)
set cut_modules [expr { [info exists ::env(PNR_CUT)] ? $::env(PNR_CUT) : {} }]
set cut_selection {}
foreach cut $cut_modules {
  set instances [instance_list $cut]
  if { [llength $instances] == 0 } {
    error "no instance of $cut to cut out of $top"
  }
  foreach path $instances {
    if { [string range $path 0 [expr { [string first "/" $path] - 1 }]] ne $top } {
      error "instance $path of $cut is not in $top"
    }
  }
  foreach pin {clk rst_n} {
    if { [llength [instance_list_from "=$cut/x:$pin"]] == 0 } {
      continue
    }
    set driven [instance_list_from "$top/w:$pin %co:+\[$pin\] $top/t:$cut %i"]
    if { [llength $driven] != [llength $instances] } {
      error "the $pin pin of some instance of $cut is not driven by the $pin port of $top"
    }
  }
  lappend cut_selection $top/t:$cut
  puts "cutting out [llength $instances] instances of $cut"
}
if { [llength $cut_selection] > 0 } {
  expose -evert -sep __ {*}$cut_selection
  delete -port $top/w:*__clk $top/w:*__rst_n

  # a connection that only passes the top on its way from one cut unit to another holds no logic of
  # the top, so its ports are removed rather than laid out as pins
  splitnets -ports $top
  yosys rename -unescape $top/x:*
  opt_clean -purge
  set dump [file join $::env(RESULTS_DIR) cut_ports.rtlil]
  write_rtlil $dump
  set passed [exec python3 [file join [file dirname [info script]] cut_feedthroughs.py] $dump $top]
  foreach name $passed {
    delete -port $top/w:$name
  }
  opt_clean -purge
  puts "removed [llength $passed] ports that only pass from one cut unit to another"
  hierarchy -check -top $top
}
