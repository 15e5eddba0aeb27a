# Timing constraints of puf_link for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (specification section 13).
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets (the same rules as the controller's flow/sojourn_puf.sdc). The
# host bus and the reset synchronizer take 30 % of the period outside the
# block in each direction. Ports wired to another block of this project share
# the period: a driver's flops must reach the port by 40 % (its output delay
# is 60 %), so the receiver may take the other 60 % (its input delay is 40 %).
# Minimum input delay: a same-clock flop's clock-to-output at the fast corner
# (34 ps for DFFHQNx1 at the smallest slew and load), less margin. Minimum
# output delay: a receiving flop's hold need at the fast corner (at most about
# 6 ps), plus margin.
set host_in_max [expr {0.3 * $clk_period}]
set host_out_max [expr {0.3 * $clk_period}]
set block_out_max [expr {0.6 * $clk_period}]
set block_in_max [expr {0.4 * $clk_period}]
set in_min 30
set out_min -10

proc constrain_inputs {max_delay min_delay ports} {
  set_input_delay -max $max_delay -clock clk [get_ports $ports]
  set_input_delay -min $min_delay -clock clk [get_ports $ports]
}
proc constrain_outputs {max_delay min_delay ports} {
  set_output_delay -max $max_delay -clock clk [get_ports $ports]
  set_output_delay -min $min_delay -clock clk [get_ports $ports]
}

constrain_inputs $host_in_max $in_min [list wb_cyc_i wb_stb_i wb_we_i wb_adr_i* wb_dat_i* wb_sel_i* rst_ni]
constrain_outputs $host_out_max $out_min [list wb_dat_o* wb_ack_o wb_err_o wb_stall_o irq_o]

# The client (the authentication sequencer) drives its streams from flops;
# the client stream outputs are flops or one gate level from flops.
constrain_inputs $block_in_max $in_min [list cli_tx_valid_i cli_tx_data_i* cli_tx_last_i cli_rx_ready_i]
constrain_outputs $block_out_max $out_min [list cli_tx_ready_o cli_tx_done_o cli_tx_status_o* \
                                             cli_rx_valid_o cli_rx_data_o* cli_rx_last_o]

# The line drive goes to the PHY, which takes 30 % like the host bus.
constrain_outputs $host_out_max $out_min [list link_tx_o link_oe_o]

# The wire is asynchronous and enters only the two-flop synchronizer, whose
# first flop may go metastable by design: its setup is bounded like a host
# input, and a hold check means nothing there.
set_input_delay -max $host_in_max -clock clk [get_ports link_rx_i]
set_false_path -hold -from [get_ports link_rx_i]
