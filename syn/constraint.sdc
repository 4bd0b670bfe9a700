set clk_period 2604
set pclk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# apb side, present in kb_ctl and kb_rx only
set apb_pattern {^(presetn|psel|penable|pwrite|paddr|pwdata|pstrb|pprot|pready|prdata|pslverr|irq)(\[|$)}
set apb_inputs {}
set apb_outputs {}
set core_inputs {}
set core_outputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "pclk"} {
    continue
  }
  if {[regexp $apb_pattern $name]} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  if {[regexp $apb_pattern [get_full_name $port]]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# The two clocks meet only inside the crossing wrappers of kb_ctl. A path
# from one clock into a register of a wrapper on the other clock is bounded to
# one period of the capturing clock, clock latency left out, and its hold
# check is cut. The bound keeps handshake data settled before the request has
# passed its two synchronizer flops, and gives every synchronizer input, the
# crossing resets included, a full period to settle. No clock group is set,
# because it would override these exceptions. A wrapper that is missing, flat
# or with hierarchy kept, stops the run rather than leave its paths unbounded.
# A box with a pin on each clock holds the wrappers, and its own run bounds them
proc boxed_crossings {} {
  set boxes {}
  foreach cell [expr {[info exists ::env(BOX_MODELS)] ? $::env(BOX_MODELS) : {}}] {
    foreach instance [get_cells -quiet -hierarchical -filter "ref_name == $cell"] {
      set name [get_full_name $instance]
      if {[llength [get_pins -quiet $name/clk]] > 0 && [llength [get_pins -quiet $name/pclk]] > 0} {
        lappend boxes $name
      }
    }
  }
  return $boxes
}

proc bound_crossing {instance clock period} {
  set cells {}
  foreach pattern [list "$instance.*" "*.$instance.*" "$instance/*" "*/$instance/*"] {
    foreach cell [get_cells -quiet -hierarchical $pattern] {
      dict set cells [get_full_name $cell] 1
    }
  }
  set registers {}
  foreach cell [all_registers -cells -clock $clock] {
    if {[dict exists $cells [get_full_name $cell]]} {
      lappend registers $cell
    }
  }
  if {[llength $registers] == 0 && [boxed_crossings] ne ""} {
    return
  }
  if {[llength $registers] == 0} {
    error "constraint.sdc: crossing $instance has no register on $clock"
  }
  set source [expr {$clock eq "clk" ? "pclk" : "clk"}]
  set_max_delay $period -ignore_clock_latency -from [get_clocks $source] -to $registers
  set_false_path -hold -from [get_clocks $source] -to $registers
}

if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  # committed set into the shadow registers, then its acknowledgment back
  bound_crossing u_cfg_cdc clk $clk_period
  bound_crossing u_cfg_cdc pclk $pclk_period
  # monitor snapshot and cause events into the register file
  bound_crossing u_snap_cdc pclk $pclk_period
  bound_crossing u_snap_cdc clk $clk_period
  bound_crossing u_event_cdc pclk $pclk_period
  bound_crossing u_event_cdc clk $clk_period
  # restart and monitor clear pulses into the core
  bound_crossing u_ctrl_cdc clk $clk_period
  bound_crossing u_ctrl_cdc pclk $pclk_period
  # enable level, loaded flag and the core reset seen by the register side
  bound_crossing u_enable_sync clk $clk_period
  bound_crossing u_loaded_sync pclk $pclk_period
  bound_crossing u_core_rst_pclk pclk $pclk_period
}

# port delays, 30 percent maximum and 5 percent minimum of the period
# rst_n and presetn get the same delays, so recovery and removal are checked rather than cut
if {[llength $core_inputs] > 0} {
  set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $core_inputs
  set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -max [expr {$clk_period * 0.3}] -clock clk $core_outputs
  set_output_delay -min [expr {$clk_period * 0.05}] -clock clk $core_outputs
}
if {[llength $apb_inputs] > 0} {
  set_input_delay -max [expr {$pclk_period * 0.3}] -clock pclk $apb_inputs
  set_input_delay -min [expr {$pclk_period * 0.05}] -clock pclk $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max [expr {$pclk_period * 0.3}] -clock pclk $apb_outputs
  set_output_delay -min [expr {$pclk_period * 0.05}] -clock pclk $apb_outputs
}
