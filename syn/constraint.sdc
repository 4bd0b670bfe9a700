set clk_period 2604
set pclk_period 10000

create_clock -name clk -period $clk_period [get_ports clk]
set apb_inputs [get_ports -quiet {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set apb_outputs [get_ports -quiet {pready prdata* pslverr irq}]
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  # the two domains meet only through the crossings in rtl/common
  set_clock_groups -asynchronous -group {clk} -group {pclk}
}

set core_inputs [remove_from_collection [all_inputs] [get_ports -quiet {clk pclk rst_n presetn psel penable pwrite paddr* pwdata* pstrb* pprot*}]]
set core_outputs [remove_from_collection [all_outputs] $apb_outputs]

# separate minimum and maximum port delays, 30 and 5 percent of the period
set_input_delay -max [expr $clk_period * 0.3] -clock clk $core_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $core_inputs
set_output_delay -max [expr $clk_period * 0.3] -clock clk $core_outputs
set_output_delay -min [expr $clk_period * 0.05] -clock clk $core_outputs
if {[llength $apb_inputs] > 0} {
  set_input_delay -max [expr $pclk_period * 0.3] -clock pclk $apb_inputs
  set_input_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_inputs
  set_output_delay -max [expr $pclk_period * 0.3] -clock pclk $apb_outputs
  set_output_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_outputs
}

# resets are released through synchronizers
set_false_path -from [get_ports -quiet {rst_n presetn}]
