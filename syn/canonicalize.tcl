# Shared modules and unit selection

# Give instances with identical bodies one module
proc merge_identical_modules { work_file } {
  write_rtlil $work_file
  set pairs [exec python3 [file dirname [info script]]/merge_modules.py $work_file]
  set maps {}
  foreach {copy kept} $pairs {
    lappend maps -map $copy $kept
  }
  puts "canonicalize: [expr { [llength $maps] / 3 }] modules are copies of another"
  if { [llength $maps] > 0 } {
    chtype {*}$maps
    hierarchy -top $::env(DESIGN_NAME)
  }
}

# Keep one unit and make it the top. A unit named as module.instance keeps the body that the
# frontend named after that instance, which picks one of several bodies of a module.
proc select_unit { unit } {
  lassign [split $unit "."] name instance
  set pattern [expr { $instance eq "" ? "${name}\$*" : "${name}\$*.${instance}" }]
  set matches [lsearch -all -inline [tee -q -s result.string select -list-mod *] $pattern]
  if { [llength $matches] == 0 } {
    error "canonicalize: no module of $unit in $::env(DESIGN_NAME)"
  }
  if { [llength $matches] > 1 } {
    error "canonicalize: $unit has [llength $matches] different bodies, so name one as\
      module.instance: $matches"
  }
  set module [lindex $matches 0]
  puts "canonicalize: synthesizing $module alone as $::env(DESIGN_NAME)"
  hierarchy -top $module
  yosys rename $module $::env(DESIGN_NAME)
  hierarchy -top $::env(DESIGN_NAME)
}

# Split indexed selects into multiplexer trees before synthesis. Otherwise a constant table indexed
# by a signal (the FFT twiddle tables) becomes a ROM, which the flow's memory check refuses above
# 4,096 bits although the PDK has no ROM macro and the table maps to logic in the end.
bmuxmap

merge_identical_modules $::env(OBJECTS_DIR)/canonicalize_work.rtlil
if { [info exists ::env(UNIT)] && $::env(UNIT) ne "" } {
  select_unit $::env(UNIT)
}
