# Post-synthesis area and timing

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit_run [expr { [info exists ::env(UNIT)] && $::env(UNIT) ne "" }]

# Read the unit budgets
set budgets [dict create]
set budget_file [file join [file dirname [info script]] budgets.txt]
set channel [open $budget_file r]
while { [gets $channel line] >= 0 } {
  if { [regexp {^\s*(#.*)?$} $line] } {
    continue
  }
  if { ![regexp {^(\w+)\s+(\d+)$} $line -> module limit] } {
    error "synth report: unparsed line in $budget_file: $line"
  }
  dict set budgets $module $limit
}
close $channel

# Sum cells, area and flops under each unit instance of the core
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set path [split [$inst getName] "/."]
  if { $unit_run } {
    set unit $::env(UNIT)
  } elseif { [llength $path] > 2 && [lindex $path 0] eq "core" } {
    set unit [lindex $path 1]
  } else {
    set unit "(top level)"
  }
  set keys [list $unit "total"]

  # Split each unit further by the instance directly below it
  set levels [split [$inst getName] "/"]
  if { $unit_run } {
    set below [lrange $levels 0 end-1]
  } elseif { [lindex $levels 0] eq "core" && [llength $levels] > 2 } {
    set below [lrange $levels 2 end-1]
  } else {
    set below {}
  }
  if { $unit_run || [llength $levels] > 2 } {
    set child [expr { [llength $below] > 0 ? [lindex $below 0] : "(unit itself)" }]
    lappend keys "sub:$unit|$child"
  }
  foreach key $keys {
    if { ![info exists cells($key)] } {
      set cells($key) 0
      set area($key) 0.0
      set flops($key) 0
      set macros($key) 0
    }
    incr cells($key)
    set area($key) [expr { $area($key) + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
    if { [$master getType] eq "BLOCK" } {
      incr macros($key)
    } elseif { [$master isSequential] } {
      incr flops($key)
    }
  }
}
if { ![info exists cells(total)] } {
  error "synth report: the netlist of $::env(DESIGN_NAME) holds no cell"
}

# Print each unit beside its budget of standard cells
proc budget_of { unit } {
  global budgets unit_run
  set module [expr { $unit_run ? $unit : "chp_$unit" }]
  if { [dict exists $budgets $module] } {
    return [dict get $budgets $module]
  }
  return ""
}

if { $unit_run } {
  puts "\nsynth report: $::env(UNIT) alone, with the parameters of the 12-slice build"
} else {
  puts "\nsynth report: cells, area and flops per unit of $::env(DESIGN_NAME)"
}
set row "%-16s %10s %8s %10s %14s %12s %10s"
puts [format $row unit cells macros flops "area (um2)" "std cells" budget]
foreach unit [lsort [array names cells]] {
  if { $unit eq "total" || [string match "sub:*" $unit] } {
    continue
  }
  set standard [expr { $cells($unit) - $macros($unit) }]
  puts [format $row $unit $cells($unit) $macros($unit) $flops($unit) \
    [format %.0f $area($unit)] $standard [budget_of $unit]]
}
if { !$unit_run } {
  puts [format $row total $cells(total) $macros(total) $flops(total) \
    [format %.0f $area(total)] [expr { $cells(total) - $macros(total) }] ""]
}

# Print the instances directly below each unit, largest first
puts "\nsynth report: instances below each unit"
set child_row "%-40s %10s %8s %10s %14s"
puts [format $child_row instance cells macros flops "area (um2)"]
foreach unit [lsort [array names cells]] {
  if { $unit eq "total" || [string match "sub:*" $unit] } {
    continue
  }
  set children {}
  foreach key [array names cells "sub:$unit|*"] {
    lappend children [list $cells($key) $key]
  }
  foreach entry [lsort -integer -decreasing -index 0 $children] {
    set key [lindex $entry 1]
    set name [join [split [string range $key 4 end] "|"] "/"]
    puts [format $child_row $name $cells($key) $macros($key) $flops($key) [format %.0f $area($key)]]
  }
}

# List the nets that placement will buffer first
puts "\nsynth report: highest fanout nets"
set fanouts {}
foreach net [$block getNets] {
  if { [$net getSigType] ni {POWER GROUND} } {
    lappend fanouts [list [llength [$net getITerms]] [$net getName]]
  }
}
foreach entry [lrange [lsort -integer -decreasing -index 0 $fanouts] 0 9] {
  puts [format "%8d  %s" {*}$entry]
}

# Read the module of every instance from the netlist, which keeps the hierarchy that the
# database loses. Names are compared without the escapes of either reader.
proc read_hierarchy { netlist } {
  set channel [open $netlist r]
  set children [dict create]
  set module ""
  while { [gets $channel line] >= 0 } {
    if { [string index $line 2] eq " " } {
      continue
    }
    if { [regexp {^module\s+\\?([^\s(]+)} $line -> name] } {
      set module $name
      dict set children $module {}
    } elseif { [string match "endmodule*" $line] } {
      set module ""
    } elseif { $module ne "" && [regexp {^  \\?(\S+)\s+\\?(\S+)\s+\($} $line -> type instance] } {
      dict lappend children $module [list [string map {\\ ""} $instance] $type]
    }
  }
  close $channel
  if { [dict size $children] == 0 } {
    error "synth report: no module in $netlist"
  }
  return $children
}

# Split the unit by module, one line per instance of the hierarchy, largest first within each level
proc report_modules { unit } {
  global block
  set netlist [file join $::env(RESULTS_DIR) 1_2_yosys.v]
  set children [read_hierarchy $netlist]
  if { ![dict exists $children $::env(DESIGN_NAME)] } {
    error "synth report: $netlist has no module $::env(DESIGN_NAME)"
  }

  # Name each instance path after its module, the frontend's suffix dropped
  set module_of [dict create "" [lindex [split $unit "."] 0]]
  set below [dict create]
  set pending [list [list "" $::env(DESIGN_NAME)]]
  while { [llength $pending] > 0 } {
    lassign [lindex $pending end] path module
    set pending [lrange $pending 0 end-1]
    dict set below $path {}
    foreach child [dict get $children $module] {
      lassign $child instance type
      if { ![dict exists $children $type] } {
        continue
      }
      set child_path [string trimleft "$path/$instance" "/"]
      dict set module_of $child_path [lindex [split $type "$"] 0]
      dict lappend below $path $child_path
      lappend pending [list $child_path $type]
    }
  }

  # Count every cell in its own instance and in each instance above it
  set keys [dict keys $module_of]
  foreach key $keys {
    foreach field {cells own flops macros} {
      set count($field,$key) 0
    }
  }
  foreach inst [$block getInsts] {
    set levels [split [string map {\\ ""} [$inst getName]] "/"]
    set parent [join [lrange $levels 0 end-1] "/"]
    if { ![dict exists $module_of $parent] } {
      error "synth report: [$inst getName] lies in no instance of $netlist"
    }
    set master [$inst getMaster]
    set macro [expr { [$master getType] eq "BLOCK" }]
    set flop [expr { !$macro && [$master isSequential] }]
    if { !$macro } {
      incr count(own,$parent)
    }
    set ancestor $parent
    while { 1 } {
      incr count(cells,$ancestor) [expr { !$macro }]
      incr count(flops,$ancestor) $flop
      incr count(macros,$ancestor) $macro
      if { $ancestor eq "" } {
        break
      }
      set ancestor [join [lrange [split $ancestor "/"] 0 end-1] "/"]
    }
  }

  # Print the tree depth first, standard cells with and without the instances below. The macro
  # tiles of a RAM wrapper are counted as the wrapper's own cells and not listed.
  puts "\nsynth report: $unit by module, cells with and without the instances below"
  set row "synth unit module: %-48s %-24s %8s %8s %8s %6s"
  puts [format $row instance module cells own flops macros]
  set pending [list ""]
  while { [llength $pending] > 0 } {
    set path [lindex $pending end]
    set pending [lrange $pending 0 end-1]
    set name [expr { $path eq "" ? "($unit)" : $path }]
    set module [dict get $module_of $path]
    set wrapper [expr { $module in {chp_ram_1p chp_ram_2p} }]
    set own [expr { $wrapper ? $count(cells,$path) : $count(own,$path) }]
    puts [format $row $name $module $count(cells,$path) $own $count(flops,$path) \
      $count(macros,$path)]
    if { $wrapper } {
      continue
    }
    set order {}
    foreach child [dict get $below $path] {
      lappend order [list $count(cells,$child) $child]
    }
    foreach entry [lsort -integer -increasing -index 0 $order] {
      lappend pending [lindex $entry 1]
    }
  }
}

if { $unit_run } {
  set unit $::env(UNIT)
  report_modules $unit
  set standard [expr { $cells($unit) - $macros($unit) }]
  set limit [budget_of $unit]
  if { $limit eq "" } {
    set verdict "no budget in the plan"
  } elseif { $standard > $limit } {
    set verdict "over its budget of $limit"
  } else {
    set verdict "within its budget of $limit"
  }
  puts "\nsynth unit: $unit $standard standard cells, $flops($unit) flops,\
    $macros($unit) macros, $verdict"
  exit
}

# Buffer and resize as placement would, still without wires, so that slack is not that of
# unbuffered nets with thousands of loads
puts "\nsynth report: worst setup endpoints, slow corner, after repair_design without wires"
repair_design
report_checks -corner slow -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -corner slow -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 3
report_wns -digits 3
report_tns -digits 3

# Report the bounded paths of the asynchronous inputs. A port whose worst path is missing or is
# not held to the bound fails the report.
puts "\nsynth report: asynchronous inputs, slow corner, bound of one clock period"
foreach port {rst_n time_mark} {
  sta::redirect_string_begin
  report_checks -corner slow -path_delay max -from [get_ports $port] -digits 3
  set text [sta::redirect_string_end]
  puts $text
  if { ![regexp {\smax_delay\n} $text] } {
    error "synth report: no path from $port under its maximum delay"
  }
  set paths [find_timing_paths -corner slow -path_delay max -from [get_ports $port] \
    -group_path_count 100 -endpoint_path_count 1]
  set worst [lindex $paths 0]
  set slack [get_property $worst slack]
  puts [format "synth report: bound from %s, %d endpoints, worst to %s, slack %.3f ns, %s" \
    $port [llength $paths] [get_full_name [get_property $worst endpoint]] $slack \
    [expr { $slack < 0 ? "missed" : "met" }]]
}
puts "\nsynth report: done"
