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
    set pins [lrange $pins 0 end-1]
    set launch [get_full_name [lindex $pins end]]
  }
  # a reset output of a box, launched at its clock pin
  if {[regexp {/p?clk$} $launch] && [llength $pins] > 1} {
    return [regexp {/[a-z_]*rst_n[a-z_]*$} [get_full_name [lindex $pins end-1]]]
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
# A box with pins on both clocks holds its crossings, which its own run bounds.
# Any path between the clocks outside it must still carry a bound.
set boxed_crossings {}
foreach cell [expr {[info exists ::env(BOX_MODELS)] ? $::env(BOX_MODELS) : {}}] {
  foreach instance [get_cells -quiet -hierarchical -filter "ref_name == $cell"] {
    set name [get_full_name $instance]
    if {[llength [get_pins -quiet $name/clk]] > 0 && [llength [get_pins -quiet $name/pclk]] > 0} {
      lappend boxed_crossings $name
    }
  }
}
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
      if {[dict size $worst] == 0 && [llength $boxed_crossings] > 0} {
        puts "crossings boxed $from $to $corner [join $boxed_crossings ,]"
      } elseif {[dict size $worst] == 0} {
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

# Timing model and abstract of the block for the entries that box it, one
# library per corner, all under the cell name MODEL_CELL. Clock source
# latency is zeroed because the model would carry it into the parent.
if {[info exists ::env(MODEL_CELL)] && $::env(MODEL_CELL) ne ""} {
  set cell $::env(MODEL_CELL)
  set base $::env(MODEL_DIR)/$cell
  set_clock_latency -source 0 [all_clocks]
  foreach corner $::env(CORNERS) {
    write_timing_model -scene $corner -library_name ${cell}_$corner -cell_name $cell ${base}_$corner.lib
  }
  # a routed block blocks its used layers whole, as the flow's own abstracts do
  write_abstract_lef {*}[expr {[string match "6_*" $stage] ? "-bloat_occupied_layers" : ""}] $base.lef.part
  set file [open $base.lef.part]
  set text [read $file]
  close $file
  regsub -all -line "^(MACRO|  FOREIGN|END) [current_design]\\M" $text "\\1 $cell" text
  set file [open $base.lef w]
  puts -nonewline $file $text
  close $file
  file delete $base.lef.part
  puts "model $cell"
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
