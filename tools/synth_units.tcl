# Cells, registers, macros and worst setup slack of each unit of a build top
#
# A cell belongs to the unit whose instance path begins its name, which needs the
# units kept as modules in the netlist. The slack of a unit is the worst over the
# data pins of its registers and the input pins of its macros, so a path counts
# in the unit where it ends. Paths to the top's outputs count in "top".

proc unit_of {name} {
  global unit_cache
  if {![regexp {^u_llc[./]([^./]+)(?:[./]([^./]+))?(?:[./]([^./]+))?} $name -> first second third]} {
    return "top"
  }
  set key "$first $second $third"
  if {[info exists unit_cache($key)]} {
    return $unit_cache($key)
  }

  set unit "top"
  if {[regexp {^g_port\[(\d+)\]$} $first -> index] && $second eq "u_port"} {
    set unit "port $index"
  } elseif {$first eq "u_xbar"} {
    set unit "request crossbar"
  } elseif {$first eq "u_rsp_return"} {
    set unit "response return"
  } elseif {[regexp {^g_slice\[(\d+)\]$} $first -> index] && $second eq "u_slice"} {
    if {[regexp {^gen_bank\[(\d+)\]$} $third -> bank]} {
      set unit "slice $index bank $bank"
    } elseif {$third eq "u_mshr_file"} {
      set unit "slice $index MSHR file"
    } elseif {$third eq "u_wbb"} {
      set unit "slice $index write-back buffer"
    } elseif {$third eq "u_rsp"} {
      set unit "slice $index response queues"
    } else {
      set unit "slice $index rest"
    }
  } elseif {[regexp {^g_mem\[(\d+)\]$} $first -> index] && $second eq "u_mem_port"} {
    set unit "memory port $index"
  } elseif {$first eq "u_regs"} {
    set unit "registers"
  }
  set unit_cache($key) $unit
  return $unit
}

proc slack_add {unit slack} {
  global unit_slack
  if {$slack >= 1e29} {
    return
  }
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
  }
}

proc slack_text {slack} {
  if {$slack >= 1e29} {
    return "none"
  }
  return [format %.0f $slack]
}

proc report_units {file} {
  global unit_cells unit_registers unit_macros unit_slack
  array unset unit_cells
  array unset unit_registers
  array unset unit_macros
  array unset unit_slack

  foreach cell [all_registers -cells] {
    set is_register([get_full_name $cell]) 1
  }

  # Cells, registers and macros
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    set unit [unit_of $name]
    if {![info exists unit_cells($unit)]} {
      set unit_cells($unit) 0
      set unit_registers($unit) 0
      set unit_macros($unit) 0
    }
    incr unit_cells($unit)
    if {[get_property $cell is_macro]} {
      incr unit_macros($unit)
      foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
        slack_add $unit [get_property $pin slack_max]
      }
    } elseif {[info exists is_register($name)]} {
      incr unit_registers($unit)
    }
  }

  # Setup slack at register inputs and top outputs
  foreach pin [all_registers -data_pins] {
    slack_add [unit_of [get_full_name $pin]] [get_property $pin slack_max]
  }
  foreach port [all_outputs] {
    slack_add "top" [get_property $port slack_max]
  }

  # One line per unit with tabs: unit, cells, registers, macros, slack in ps
  set channel [open $file w]
  foreach unit [lsort -dictionary [array names unit_cells]] {
    if {![info exists unit_slack($unit)]} {
      set unit_slack($unit) 1e30
    }
    puts $channel [join [list $unit $unit_cells($unit) $unit_registers($unit) \
      $unit_macros($unit) [slack_text $unit_slack($unit)]] "\t"]
  }
  close $channel
}
