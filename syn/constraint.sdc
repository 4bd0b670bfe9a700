set clk_period 2604
set pclk_period 10000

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

if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  # the two domains meet only in the synchronizers and handshake crossings of the common library
  set_clock_groups -asynchronous -group {clk} -group {pclk}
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
