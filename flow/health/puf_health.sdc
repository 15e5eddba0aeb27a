# Timing constraints of puf_health for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (specification section 12).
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

# The response stream and the events come from the controller's flops, the
# stream's ready from the key generator's; alarm_o and healthy_o are flops
# that the key generator and the authentication sequencer take.
constrain_inputs $block_in_max $in_min [list resp_valid_i resp_ready_i resp_data_i* resp_last_i \
                                          evt_valid_i evt_reliable_i evt_stage2_i]
constrain_outputs $block_out_max $out_min [list alarm_o healthy_o]
