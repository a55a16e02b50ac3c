# ============================================================================
# macro_clock.tcl
# RAM macro clocks taken from the register tree
# ============================================================================

# Clock tree synthesis builds the macro clock pins a tree of their own. With
# eight macros it stops after one level, and each of its two buffers drives
# four 25 fF macro clock pins over some 360 um of unbuffered wire, which put
# the macro clock up to 100 ps behind the registers that write the macro.
# The script runs after clock tree synthesis, which is then left without
# its timing repair (SKIP_CTS_REPAIR_TIMING). Each macro clock pin gets a
# buffer of its own beside the pin, fed from the last register tree buffer
# that is common to the clocks of every flop driving the macro, and the
# separate macro tree is removed. The macro clock then leaves the register
# tree ahead of its writers, while the 218 ps access time of the macro
# keeps its read side clear. The repair that clock tree synthesis skipped
# follows.
namespace eval scn_macro_clock {
  variable parent
  variable macro_pins {}
}

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# A tree buffer has one input and a connected output. Flops, macros and the
# dummy loads of clock tree synthesis do not.
proc scn_macro_clock::tree_buffer {inst} {
  if { [[$inst getMaster] isBlock] } {
    return 0
  }
  set inputs 0
  set outputs 0
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] } {
      incr inputs
    } elseif { [$iterm isOutputSignal] && [$iterm getNet] ne "NULL" } {
      incr outputs
    }
  }
  return [expr {$inputs == 1 && $outputs == 1}]
}

proc scn_macro_clock::output_net {inst} {
  foreach iterm [$inst getITerms] {
    if { [$iterm isOutputSignal] } {
      return [$iterm getNet]
    }
  }
  return NULL
}

# Parent buffer of every tree buffer, and the macro clock pins
proc scn_macro_clock::walk {net parent_name} {
  variable parent
  variable macro_pins
  foreach iterm [$net getITerms] {
    if { ![$iterm isInputSignal] } {
      continue
    }
    set inst [$iterm getInst]
    if { [[$inst getMaster] isBlock] } {
      lappend macro_pins $iterm
    } elseif { [tree_buffer $inst] } {
      set parent([$inst getName]) $parent_name
      walk [output_net $inst] [$inst getName]
    }
  }
}

# Buffers from the root down to a buffer
proc scn_macro_clock::path {name} {
  variable parent
  set buffers {}
  while { $name ne "" } {
    set buffers [linsert $buffers 0 $name]
    set name $parent($name)
  }
  return $buffers
}

# Last buffer common to the clocks of the flops that drive a macro
proc scn_macro_clock::tap {macro clock_iterm} {
  variable parent
  set common {}
  set first 1
  foreach iterm [$macro getITerms] {
    set net [$iterm getNet]
    if { $iterm eq $clock_iterm || ![$iterm isInputSignal] || $net eq "NULL" } {
      continue
    }
    set driver [$net getFirstOutput]
    if { $driver eq "NULL" } {
      continue
    }
    foreach flop_iterm [[$driver getInst] getITerms] {
      set clock_net [$flop_iterm getNet]
      if { ![$flop_iterm isInputSignal] || $clock_net eq "NULL" } {
        continue
      }
      set leaf [$clock_net getFirstOutput]
      if { $leaf eq "NULL" || ![info exists parent([[$leaf getInst] getName])] } {
        continue
      }
      set buffers [path [[$leaf getInst] getName]]
      if { $first } {
        set common $buffers
        set first 0
      } else {
        set depth 0
        while { $depth < [llength $common] && $depth < [llength $buffers]
                && [lindex $common $depth] eq [lindex $buffers $depth] } {
          incr depth
        }
        set common [lrange $common 0 [expr {$depth - 1}]]
      }
    }
  }
  return [lindex $common end]
}

# ----------------------------------------------------------------------------
# Macro clock buffers
# ----------------------------------------------------------------------------
# Lower left corner of a buffer one site outside the macro edge nearest the
# pin, on the site grid of the core. Detailed placement then moves it to the
# nearest legal site.
proc scn_macro_clock::spot {macro pin master} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set site [[lindex [$block getRows] 0] getSite]
  set halo_x [$site getWidth]
  set halo_y [$site getHeight]
  set width [$master getWidth]
  set height [$master getHeight]

  set box [$macro getBBox]
  set x [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set y [expr {([$pin yMin] + [$pin yMax]) / 2}]
  set left [expr {$x - [$box xMin]}]
  set right [expr {[$box xMax] - $x}]
  set bottom [expr {$y - [$box yMin]}]
  set top [expr {[$box yMax] - $y}]
  set nearest [lindex [lsort -integer [list $left $right $bottom $top]] 0]
  if { $nearest == $left } {
    set x [expr {[$box xMin] - $halo_x - $width}]
    set y [expr {$y - $height / 2}]
  } elseif { $nearest == $right } {
    set x [expr {[$box xMax] + $halo_x}]
    set y [expr {$y - $height / 2}]
  } elseif { $nearest == $bottom } {
    set x [expr {$x - $width / 2}]
    set y [expr {[$box yMin] - $halo_y - $height}]
  } else {
    set x [expr {$x - $width / 2}]
    set y [expr {[$box yMax] + $halo_y}]
  }

  set x [expr {max([$core xMin], min($x, [$core xMax] - $width))}]
  set y [expr {max([$core yMin], min($y, [$core yMax] - $height))}]
  set x [expr {[$core xMin] + ($x - [$core xMin]) / [$site getWidth] * [$site getWidth]}]
  set y [expr {[$core yMin] + ($y - [$core yMin]) / [$site getHeight] * [$site getHeight]}]
  return [list $x $y]
}

proc scn_macro_clock::run {} {
  variable macro_pins
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set master [[ord::get_db] findMaster BUFx24_ASAP7_75t_R]

  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      set port [$block findBTerm [get_full_name $source]]
      if { $port ne "NULL" && [$port getNet] ne "NULL" } {
        walk [$port getNet] ""
      }
    }
  }

  # Buffers
  set old_nets {}
  set count 0
  foreach iterm $macro_pins {
    set macro [$iterm getInst]
    set tap_name [tap $macro $iterm]
    if { $tap_name eq "" } {
      utl::error FLW 13 "No register clock buffer drives the writers of [$macro getName]"
    }
    set tap_inst [$block findInst $tap_name]
    lassign [spot $macro [$iterm getBBox] $master] x y
    lassign [$tap_inst getLocation] tap_x tap_y

    set buffer [odb::dbInst_create $block $master "macro_clkbuf_$count"]
    set net [odb::dbNet_create $block "macro_clknet_$count"]
    $net setSigType CLOCK
    lappend old_nets [$iterm getNet]
    $iterm disconnect
    [$buffer findITerm A] connect [output_net $tap_inst]
    [$buffer findITerm Y] connect $net
    $iterm connect $net
    $buffer setLocation $x $y
    $buffer setPlacementStatus PLACED
    puts [format "macro_clock.tcl: macro_clkbuf_%d at %.3f %.3f from %s (%.1f um) drives %s" \
      $count [expr {double($x) / $dbu}] [expr {double($y) / $dbu}] $tap_name \
      [expr {double(abs($tap_x - $x) + abs($tap_y - $y)) / $dbu}] [$macro getName]]
    incr count
  }

  # Macro tree buffers left without loads, up to the net that still feeds
  # the register tree
  set removed 0
  set nets [lsort -unique $old_nets]
  while { [llength $nets] > 0 } {
    set next {}
    foreach net $nets {
      set loads 0
      foreach iterm [$net getITerms] {
        if { [$iterm isInputSignal] } {
          incr loads
        }
      }
      set driver [$net getFirstOutput]
      if { $loads > 0 || $driver eq "NULL" || [llength [$net getBTerms]] > 0 } {
        continue
      }
      set inst [$driver getInst]
      if { ![tree_buffer $inst] } {
        continue
      }
      foreach input [$inst getITerms] {
        if { [$input isInputSignal] } {
          lappend next [$input getNet]
        }
      }
      odb::dbInst_destroy $inst
      odb::dbNet_destroy $net
      incr removed
    }
    set nets [lsort -unique $next]
  }
  puts "macro_clock.tcl: $count macro clock buffers, $removed macro tree buffers removed"
}

scn_macro_clock::run

# ----------------------------------------------------------------------------
# Repair
# ----------------------------------------------------------------------------
# The steps that the flow's clock tree synthesis step runs after the tree,
# from its legalization on
detailed_placement
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
