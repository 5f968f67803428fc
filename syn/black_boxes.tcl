# black-box instances keep the parameters of their rtl module, which the netlist readers of
# openroad and opensta reject, so they are dropped. a black box is linked later from the netlist
# of its own synthesis run.
#
# slang also gives every instance its own module, so the lanes of the bank would map four
# engines. a module named in SYN_SHARED_MODULES is read once here instead, with the parameters
# of its instances, and every instance shares it.
set shared_modules [expr { [info exists ::env(SYN_SHARED_MODULES)] ? $::env(SYN_SHARED_MODULES) : {} }]
set rtl_dir [file normalize [file join [file dirname [info script]] .. rtl]]

proc instance_list { module_name } {
  set listed [string trim [tee -q -s result.string select -list t:$module_name]]
  if { $listed eq "" } {
    return {}
  }
  return [split $listed "\n"]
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
