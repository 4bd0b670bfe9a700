# worst slack per corner at one stage of a flow run
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(STAGE)] ? $::env(STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc

# parasitics from extraction, else from placement, else none
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
} elseif {![regexp {^[12]_} $stage]} {
  estimate_parasitics -placement
}

# Reset nets are buffered only during placement, so before it the recovery
# and removal checks are turned off and only data pins are timed.
if {[regexp {^[123]_} $stage]} {
  set ::sta_recovery_removal_checks_enabled 0
}

# clocks stay ideal until the clock tree is built
if {[regexp {^[456]_} $stage]} {
  set_propagated_clock [all_clocks]
}

# Before placement the reset ports and the reset synchronizer outputs drive
# their whole domain through one unbuffered net. Paths launched there are left
# out, and the raw figure is printed beside the data figure.
proc is_reset_launch {path_end} {
  set pins [[$path_end path] pins]
  set launch [get_full_name [lindex $pins end]]
  if {[regexp {^(rst_n|presetn)$} $launch]} {
    return 1
  }
  if {[regexp {^p?clk$} $launch] && [llength $pins] > 1} {
    set launch [get_full_name [lindex $pins end-1]]
  }
  return [regexp {rst_n_out} $launch]
}

proc data_path {check corner} {
  set ends [find_timing_paths -path_delay $check -corner $corner \
    -group_path_count 500 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    if {![is_reset_launch $path_end]} {
      return $path_end
    }
  }
  return ""
}

set failed 0
set pre_place [regexp {^[123]_} $stage]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -$check -corner $corner]
    if {$pre_place} {
      puts [format "raw slack %s %s %s %.1f" $stage $corner $check $slack]
      set path_end [data_path $check $corner]
      if {$path_end eq ""} {
        puts "no data path found at $corner $check"
        set failed 1
        continue
      }
      set slack [expr {[$path_end slack] * 1e12}]
      if {$corner eq "WC" && $check eq "max"} {
        set pins [[$path_end path] pins]
        set worst_data_to [lindex $pins 0]
        set worst_data_from [lindex $pins end]
        if {[llength $pins] > 1 && [regexp {^p?clk$} [get_full_name $worst_data_from]]} {
          set worst_data_from [lindex $pins end-1]
        }
      }
    } elseif {$corner eq "WC" && $check eq "max"} {
      set path_end [lindex [find_timing_paths -path_delay max -corner WC -sort_by_slack] 0]
      set pins [[$path_end path] pins]
      set worst_data_to [lindex $pins 0]
      set worst_data_from [lindex $pins end]
      # with propagated clocks the pin list starts in the clock tree, so take the launching clock pin
      foreach pin [lreverse $pins] {
        if {[get_property $pin is_register_clock]} {
          set worst_data_from $pin
          break
        }
      }
    }
    puts [format "slack %s %s %s %.1f" $stage $corner $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}

# Crossings between clk and pclk. Every path between the two clocks must
# carry the bound of its crossing and no hold check. The worst bound slack of
# each crossing wrapper and capturing clock is printed per corner, and any
# other path between the clocks fails the run.
if {[llength [get_clocks -quiet pclk]] == 0} {
  puts "crossings none"
} else {
  foreach corner $::env(CORNERS) {
    foreach {from to} {clk pclk pclk clk} {
      set worst {}
      set unbounded 0
      foreach path_end [find_timing_paths -path_delay max -corner $corner \
          -from [get_clocks $from] -to [get_clocks $to] -group_path_count 100000 \
          -endpoint_path_count 1 -sort_by_slack] {
        if {$pre_place && [is_reset_launch $path_end]} {
          continue
        }
        set pins [[$path_end path] pins]
        set end [get_full_name [lindex $pins 0]]
        set start [lindex $pins end]
        foreach pin [lreverse $pins] {
          if {[get_property $pin is_register_clock]} {
            set start $pin
            break
          }
        }
        if {![$path_end is_path_delay]} {
          if {$unbounded == 0} {
            puts "crossing unbounded $from $to $corner $end"
          }
          incr unbounded
          continue
        }
        set instance outside
        regexp {(?:^|[./])(u_[a-z_]+_(?:cdc|sync)|u_core_rst_pclk)[./]} $end -> instance
        set slack [expr {[$path_end slack] * 1e12}]
        if {![dict exists $worst $instance]} {
          dict set worst $instance [list $slack 0 [get_full_name $start] $end]
        }
        dict set worst $instance [lreplace [dict get $worst $instance] 1 1 \
          [expr {[lindex [dict get $worst $instance] 1] + 1}]]
      }
      dict for {instance item} $worst {
        lassign $item slack count start end
        puts [format "crossing %s %s %s %.1f %d %s %s" $instance $to $corner $slack $count $start $end]
        if {$slack < 0 || $instance eq "outside"} {
          set failed 1
        }
      }
      if {[dict size $worst] == 0} {
        puts "crossing missing $from $to $corner"
        set failed 1
      }
      if {$unbounded > 0} {
        puts "crossing unbounded count $from $to $corner $unbounded"
        set failed 1
      }
      set held [find_timing_paths -path_delay min -corner $corner -from [get_clocks $from] \
        -to [get_clocks $to] -group_path_count 1 -endpoint_path_count 1]
      if {[llength $held] > 0} {
        puts "crossing hold $from $to $corner [get_full_name [lindex [[lindex $held 0] path] pins] 0]]"
        set failed 1
      }
    }
  }
}

# start and end of the worst path, and the worst endpoint under each prefix of SLACK_PREFIXES
if {[info exists worst_data_to]} {
  puts [format "worst path %s %s" [get_full_name $worst_data_from] [get_full_name $worst_data_to]]
}
# the two sides of an unregistered boundary: the worst path from an input port and the latest
# arrival at an output port, so that a path across two runs can be summed
set input_slack ""
foreach port [all_inputs] {
  # an unused port reports its input delay as a negative slack
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq "" || [llength [get_pins -quiet -of_objects $net]] == 0} {
    continue
  }
  if {![regexp {^(p?clk|rst_n|presetn)$} [get_full_name $port]]} {
    set slack [get_property $port slack_max]
    if {$slack ne "" && ($input_slack eq "" || $slack < $input_slack)} {
      set input_slack $slack
    }
  }
}
if {$input_slack ne ""} {
  puts [format "input slack WC max %.1f" $input_slack]
}
if {[llength [all_outputs]] > 0} {
  foreach path_end [find_timing_paths -path_delay max -corner WC -to [all_outputs] \
      -group_path_count 100 -endpoint_path_count 1 -sort_by_slack] {
    if {!($pre_place && [is_reset_launch $path_end])} {
      puts [format "output arrival WC max %.1f" [expr {[$path_end data_arrival_time] * 1e12}]]
      break
    }
  }
}
# Paths into a module of BLACK_BOX_MODULES end at its box input registers. The
# latest arrival there is printed, over all paths and over the paths launched
# at a register, to be added to the port to register time of the module from
# its own run. A path from an input port carries the full input delay.
if {[info exists ::env(BLACK_BOX_MODULES)] && [string trim $::env(BLACK_BOX_MODULES)] ne ""} {
  set found 0
  foreach path_end [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
      -endpoint_path_count 1 -sort_by_slack] {
    set pins [[$path_end path] pins]
    set end [get_full_name [lindex $pins 0]]
    if {![string match "*box_in_*" $end] || ($pre_place && [is_reset_launch $path_end])} {
      continue
    }
    set start [lindex $pins end]
    set from_port [expr {[llength $pins] == 1 || ![regexp {^p?clk$} [get_full_name $start]]}]
    if {!$from_port} {
      set start [lindex $pins end-1]
    }
    set arrival [expr {[$path_end data_arrival_time] * 1e12}]
    if {$found == 0} {
      puts [format "box input arrival WC max %.1f %s %s" $arrival [get_full_name $start] $end]
      set found 1
    }
    if {!$from_port} {
      puts [format "box input arrival from a register WC max %.1f %s %s" $arrival \
        [get_full_name $start] $end]
      set found 2
      break
    }
  }
  if {!$found} {
    puts "no path ends at a box input"
    set failed 1
  }
}
if {[info exists ::env(SLACK_PREFIXES)]} {
  set ends [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
    -endpoint_path_count 1 -sort_by_slack]
  foreach prefix $::env(SLACK_PREFIXES) {
    set found 0
    foreach path_end $ends {
      set pins [[$path_end path] pins]
      set end [get_full_name [lindex $pins 0]]
      if {[string first $prefix $end] == 0 && !($pre_place && [is_reset_launch $path_end])} {
        set start [lindex $pins end]
        if {[llength $pins] > 1 && [regexp {^p?clk$} [get_full_name $start]]} {
          set start [lindex $pins end-1]
        }
        puts [format "prefix slack %s %.1f %s %s" $prefix [expr {[$path_end slack] * 1e12}] \
          [get_full_name $start] $end]
        set found 1
        break
      }
    }
    if {!$found} {
      puts "no path ends under $prefix"
      set failed 1
    }
  }
}

# worst endpoints and the worst path
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay min -corner WC -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay max -corner WC -fields {fanout}
if {[info exists worst_data_to]} {
  puts "worst data path"
  report_checks -path_delay max -corner WC -fields {fanout} \
    -from $worst_data_from -to $worst_data_to
}

# parasitics and routed nets of a finished layout
if {[string match "6_*" $stage]} {
  puts "parasitics [expr {[file exists $spef] ? {extracted} : {estimated}}]"
  set nets 0
  set routed 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] ne "NULL"} {
      incr routed
    }
  }
  puts "nets routed $routed of $nets"
  if {$routed != $nets} {
    set failed 1
  }
}

# router violations left in the layout
set drc $::env(REPORTS_DIR)/5_route_drc.rpt
if {[string match "6_*" $stage] && [file exists $drc] && [file size $drc] > 0} {
  puts "router violations in $drc"
  set failed 1
}
if {$failed} {
  exit 1
}
