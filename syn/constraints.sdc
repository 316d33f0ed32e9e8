# times in ps and loads in fF, the units of the ASAP7 libraries

# clocks

# the recovered clock is the 9.95328 Gb/s line rate divided by the word width
set line_width [llength [get_ports {rx_data[*]}]]
set line_period [expr {round($line_width * 1.0e6 / 9953.28)}]
set apb_period 10000

create_clock -name clk_line -period $line_period [get_ports clk_line]
create_clock -name pclk -period $apb_period [get_ports pclk]

set_clock_uncertainty -setup 50 [get_clocks {clk_line pclk}]
set_clock_uncertainty -hold 20 [get_clocks {clk_line pclk}]

# port budgets

set line_in_max [expr {0.25 * $line_period}]
set line_in_min [expr {0.05 * $line_period}]
set line_out_max [expr {0.25 * $line_period}]
set line_out_min 0
set apb_in_max [expr {0.30 * $apb_period}]
set apb_in_min [expr {0.05 * $apb_period}]
set apb_out_max [expr {0.30 * $apb_period}]
set apb_out_min 0

# The subsystem top hbl_onu has the XGEM stream, the SDU source and dying
# gasp in place of the PHY's downstream stream, grant ports and upstream
# stream. Both tops take the same line budgets.
set line_inputs [get_ports {rx_data[*] rx_sd tx_strobe rst_line_n}]
set line_outputs [get_ports {line_active rx_slip tx_data[*] tx_en[*] pps tod_sec[*]
  tod_ns[*]}]
if {[llength [get_ports -quiet m_xgem_tvalid]] > 0} {
  lappend line_inputs {*}[get_ports {sdu_req_ready s_sdu_tvalid s_sdu_tdata[*]
    s_sdu_tkeep[*] s_sdu_tlast s_sdu_tuser[*] dying_gasp}]
  lappend line_outputs {*}[get_ports {m_xgem_tvalid m_xgem_tdata[*] m_xgem_tkeep[*]
    m_xgem_tlast m_xgem_tuser[*] sdu_req_valid sdu_req[*] s_sdu_tready}]
} else {
  lappend line_inputs {*}[get_ports {grant_req_valid grant_req[*] s_axis_tvalid
    s_axis_tdata[*] s_axis_tkeep[*] s_axis_tlast}]
  lappend line_outputs {*}[get_ports {m_axis_tvalid m_axis_tdata[*] m_axis_tlast
    m_axis_tuser[*] grant_req_ready grant_rsp_valid grant_rsp[*] s_axis_tready}]
}
set apb_inputs [get_ports {paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]
  presetn}]
set apb_outputs [get_ports {prdata[*] pready pslverr irq}]

set_input_delay -max $line_in_max -clock clk_line $line_inputs
set_input_delay -min $line_in_min -clock clk_line $line_inputs
set_output_delay -max $line_out_max -clock clk_line $line_outputs
set_output_delay -min $line_out_min -clock clk_line $line_outputs
set_input_delay -max $apb_in_max -clock pclk $apb_inputs
set_input_delay -min $apb_in_min -clock pclk $apb_inputs
set_output_delay -max $apb_out_max -clock pclk $apb_outputs
set_output_delay -min $apb_out_min -clock pclk $apb_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $line_inputs $apb_inputs]
set_load 2.0 [concat $line_outputs $apb_outputs]

# A port left out of the lists above would go untimed, so every port but the
# two clocks must be in them.
set budgeted [llength [concat $line_inputs $line_outputs $apb_inputs $apb_outputs]]
set ports [expr {[llength [all_inputs -no_clocks]] + [llength [all_outputs]]}]
if {$budgeted != $ports} {
  error "[expr {$ports - $budgeted}] of $ports ports have no input or output delay"
}

# clock crossings

# The two clocks are asynchronous, so no edge pair of theirs means anything.
# Hold and removal across them are not checked, and every crossing gets a
# data-path-only bound in place of a clock-derived setup check.
set_false_path -hold -from [get_clocks clk_line] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk_line]

# APB to line: the request toggle into its synchronizer and the held request
# bus into the line register file, in the PHY and in the framing sublayer of
# hbl_onu alike, and the PHY's clock-stop force into the clear of its reset
# synchronizer. The bus is sampled two line edges after the request reaches
# its first stage, so one line period on both keeps the bus settled before it
# is taken.
set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk_line] $line_period

# line to APB: the acknowledge, heartbeat and interrupt of each register block
# into their synchronizers, and the line reset into the APB reset
# synchronizers. One line period leaves each first stage nearly a whole APB
# period to settle.
set_max_delay -ignore_clock_latency -from [get_clocks clk_line] -to [get_clocks pclk] $line_period

# The held response bus of each register block reaches prdata through the
# read mux with no register. It is read no earlier than two APB edges after
# the acknowledge changes, and it changes only with the acknowledge, so one
# APB period (with the port's output budget) is the bound.
set_max_delay -ignore_clock_latency -from [get_clocks clk_line] -to [get_ports {prdata[*]}] $apb_period

# exceptions

# The clock-stop force is set from pclk and gates tx_en with no line clock
# edge, because the line clock has stopped when it matters. Its launch has no
# line edge to be measured from, so the path is false.
set_false_path -from [get_clocks pclk] -to [get_ports {tx_en[*]}]

# The raw resets reach only the clears of the reset synchronizers, which
# take them at any time and release them on their own clock. The synchronized
# resets are timed for recovery and removal after placement.
set_false_path -from [get_ports {rst_line_n presetn}]
