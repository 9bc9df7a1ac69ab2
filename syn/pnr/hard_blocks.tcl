# =============================================================================
# hard_blocks.tcl : hard-block instances checked and stripped of parameters
# =============================================================================
# Sourced by the flow's synthesis after elaboration, in a unit that places
# hard blocks. PNR_BLOCK_CELLS holds top:KEY=VALUE,... per block, the sizes
# its layout was made at. Every instance must carry those values, and its
# parameters are then removed, because the netlist reader of the flow takes
# no parameters on a library cell.

foreach block $::env(PNR_BLOCK_CELLS) {
  lassign [split $block :] cell sizes
  set expected [dict create]
  foreach pair [split $sizes ,] {
    if {$pair eq "" || $pair eq "-"} continue
    lassign [split $pair =] key value
    dict set expected $key $value
  }

  # Instances and their parameters
  set instances [dict create]
  set current ""
  foreach line [split [tee -q -s result.string dump t:$cell] "\n"] {
    if {[regexp "^\\s*cell \\\\$cell (\\S+)" $line -> name]} {
      set current $name
      dict set instances $current [dict create]
    } elseif {$current ne "" && [regexp {^\s*parameter \\(\S+) (\S+)} $line -> key value]} {
      dict set instances $current $key $value
    } elseif {[regexp {^\s*end\s*$} $line]} {
      set current ""
    }
  }
  if {[dict size $instances] == 0} {
    error "hard block $cell has no instance in $::env(DESIGN_NAME)"
  }

  # Sizes against the block's layout
  set names {}
  dict for {name params} $instances {
    dict for {key value} $expected {
      if {![dict exists $params $key] || [dict get $params $key] != $value} {
        error "hard block $name has $key [expr {[dict exists $params $key] ? [dict get $params $key] : {unset}}], its layout $value"
      }
    }
    foreach key [dict keys $params] {
      if {[lsearch -exact $names $key] < 0} { lappend names $key }
    }
  }
  foreach key $names {
    setparam -unset $key t:$cell
  }
  puts "hard block $cell: [dict size $instances] instances, [llength $names] parameters removed"
}
