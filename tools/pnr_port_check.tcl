# laypnr, after each repair step: a kept instance may gain an input pin only where the proof
# script can take it back, a copy of another input bit of the same instance through buffers and
# inverters of the parent. Any other new pin ends the layout here, naming the instance and the pin,
# because its proof would have to build the instance into its parent and may give no answer.

proc pin_root {net} {
  set inverted 0
  set seen {}
  while {$net ne "NULL" && $net ni $seen} {
    lappend seen $net
    set driver ""
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        set driver $iterm
        break
      }
    }
    if {$driver eq ""} {
      break
    }
    set inst [$driver getInst]
    set master [[$inst getMaster] getName]
    if {[string match INV* $master]} {
      set inverted [expr {!$inverted}]
    } elseif {![string match BUF* $master] && ![string match HB* $master]} {
      break
    }
    set input [$inst findITerm A]
    if {$input eq "NULL"} {
      break
    }
    # a net inside the parent that meets no port has no module net
    set net [$input getModNet]
    if {$net eq "NULL"} {
      set net [$input getNet]
    }
  }
  return [list $net $inverted]
}

# the input bit of the same instance that a new pin copies, as "pin" or "~pin", else empty
proc copied_pin {inst pin known} {
  set root [pin_root [$pin getModNet]]
  if {[lindex $root 0] eq "NULL"} {
    return ""
  }
  foreach other [$inst getModITerms] {
    set name [$other getName]
    if {$other eq $pin || ![dict exists $known $name] || [[$other getChildModBTerm] getIoType] ne "INPUT"} {
      continue
    }
    set source [pin_root [$other getModNet]]
    if {[lindex $source 0] eq [lindex $root 0]} {
      return [expr {[lindex $source 1] != [lindex $root 1] ? "~$name" : $name}]
    }
  }
  return ""
}

proc check_module_pins {} {
  set block [ord::get_db_block]
  set insts [$block getModInsts]
  if {[llength $insts] == 0} {
    return
  }
  set path [file join $::env(OBJECTS_DIR) module_pins.txt]
  if {![file exists $path]} {
    error "kept module pins: $path is missing, so new pins cannot be checked"
  }
  set known [dict create]
  set file [open $path]
  while {[gets $file line] >= 0} {
    set pins [dict create]
    foreach pin [lrange $line 1 end] {
      dict set pins $pin 1
    }
    dict set known [lindex $line 0] $pins
  }
  close $file

  # each new pin with what it copies, at every instance of its module
  set failed {}
  set copies [dict create]
  set count [dict create]
  foreach inst $insts {
    set module [[$inst getMaster] getName]
    dict incr count $module
    set name [$inst getHierarchicalName]
    if {![dict exists $known $name]} {
      lappend failed "$name ($module) is an instance that the floorplan did not have"
      continue
    }
    set pins [dict get $known $name]
    foreach pin [$inst getModITerms] {
      if {[dict exists $pins [$pin getName]]} {
        continue
      }
      set copy ""
      if {[[$pin getChildModBTerm] getIoType] eq "INPUT"} {
        set copy [copied_pin $inst $pin $pins]
      }
      set net [lindex [pin_root [$pin getModNet]] 0]
      set source [expr {$net eq "NULL" ? "no net" : [$net getName]}]
      dict lappend copies [list $module [$pin getName]] [list $name $copy $source]
    }
  }

  dict for {key places} $copies {
    lassign $key module pin
    set answers [lsort -unique [lmap place $places {lindex $place 1}]]
    set answer [lindex $answers 0]
    if {[llength $places] == [dict get $count $module] && [llength $answers] == 1 && $answer ne ""} {
      puts "kept module pins: $module.$pin copies $answer, which the proof takes back"
      continue
    }
    foreach place $places {
      lassign $place name copy source
      if {$copy eq ""} {
        lappend failed "$name ($module) has the new pin $pin behind $source, which copies none of its input bits"
      } else {
        lappend failed "$name ($module) has the new pin $pin, a copy of $copy, which the other instances of\
          $module do not share"
      }
    }
  }
  if {[llength $failed] > 0} {
    foreach line $failed {
      puts "kept module pins: $line"
    }
    error "kept module pins: [llength $failed] new pins that the proof cannot take back"
  }
  if {[dict size $copies] == 0} {
    puts "kept module pins: no new pins"
  } else {
    puts "kept module pins: [dict size $copies] new pins, all taken back by the proof"
  }
}

check_module_pins
