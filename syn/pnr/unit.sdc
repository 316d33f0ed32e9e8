# times in ps and loads in fF, the units of the ASAP7 libraries

# clocks

# the line clock of the XG-PON W = 32 build, 311.04 MHz
set line_period 3215
set apb_period 10000

set line_clock_port [get_ports -quiet {clk clk_line}]
set apb_clock_port [get_ports -quiet pclk]

create_clock -name clk_line -period $line_period $line_clock_port
set clocks [get_clocks clk_line]
if {[llength $apb_clock_port]} {
  create_clock -name pclk -period $apb_period $apb_clock_port
  set clocks [get_clocks {clk_line pclk}]

  # the register block is the only unit with both clocks, which meet there
  # only through synchronizers and the handshake, as at the top
  set_clock_groups -asynchronous -group [get_clocks clk_line] -group [get_clocks pclk]
}

set_clock_uncertainty -setup 50 $clocks
set_clock_uncertainty -hold 20 $clocks

# port budgets

# the same shares of the period as at the top's ports
set line_in_max [expr {0.25 * $line_period}]
set line_in_min [expr {0.05 * $line_period}]
set line_out_max [expr {0.25 * $line_period}]
set line_out_min 0
set apb_in_max [expr {0.30 * $apb_period}]
set apb_in_min [expr {0.05 * $apb_period}]
set apb_out_max [expr {0.30 * $apb_period}]
set apb_out_min 0

# every port that is neither a clock nor on the APB side belongs to the line clock
set apb_inputs [get_ports -quiet {paddr[*] psel penable pwrite pwdata[*] pstrb[*] presetn}]
set apb_outputs [get_ports -quiet {prdata[*] pready pslverr irq tx_force_off}]
set other_names {}
foreach port [concat $line_clock_port $apb_clock_port $apb_inputs $apb_outputs] {
  lappend other_names [get_full_name $port]
}
set line_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $other_names [get_full_name $port]] < 0} {
    lappend line_inputs $port
  }
}
set line_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $other_names [get_full_name $port]] < 0} {
    lappend line_outputs $port
  }
}

set_input_delay -max $line_in_max -clock clk_line $line_inputs
set_input_delay -min $line_in_min -clock clk_line $line_inputs
set_output_delay -max $line_out_max -clock clk_line $line_outputs
set_output_delay -min $line_out_min -clock clk_line $line_outputs
if {[llength $apb_clock_port]} {
  set_input_delay -max $apb_in_max -clock pclk $apb_inputs
  set_input_delay -min $apb_in_min -clock pclk $apb_inputs
  set_output_delay -max $apb_out_max -clock pclk $apb_outputs
  set_output_delay -min $apb_out_min -clock pclk $apb_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $line_inputs $apb_inputs]
set_load 2.0 [concat $line_outputs $apb_outputs]

# exceptions

# signal detect comes from the optical module with no clock and is sampled
# only by a two-stage synchronizer
set rx_sd [get_ports -quiet rx_sd]
if {[llength $rx_sd]} {
  set_false_path -from $rx_sd
}
