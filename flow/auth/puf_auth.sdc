# Timing constraints of puf_auth for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (authentication specification section 13).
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

# The link's client streams, the key port, the rng stream, the health alarm
# and the self-test flag come from flops of blocks on the same clock; id_h_i
# and provision_en_i are fuse or tie levels, timed alike. Every output to
# those blocks is a flop or decoded from flops.
constrain_inputs $block_in_max $in_min [list lnk_tx_ready_i lnk_tx_done_i lnk_tx_status_i* \
                                          lnk_rx_valid_i lnk_rx_data_i* lnk_rx_last_i]
constrain_inputs $block_in_max $in_min [list key_valid_i key_i* rng_valid_i rng_data_i* alarm_i \
                                          selftest_fail_i provision_en_i id_h_i* sk_ack_i]
constrain_outputs $block_out_max $out_min [list lnk_tx_valid_o lnk_tx_data_o* lnk_tx_last_o \
                                             lnk_rx_ready_o key_ack_o rng_ready_o sk_valid_o sk_o*]

# key_i is a flop of the key generator that changes only at an edge whose
# preceding cycle has key_valid_i low or key_ack_o high (key generator
# specification section 14), and the sequencer takes it only at an edge whose
# preceding cycle has key_valid_i high and key_ack_o low. So key_i never
# changes at a take edge: it holds for a period after each take, and its hold
# check is against the edge one period earlier. key_valid_i keeps its
# ordinary hold check.
set_multicycle_path -hold 1 -from [get_ports key_i*]

# id_h_i is a constant; provision_en_i is a one-time bit that the integrator
# changes only while no session runs (section 7.6), so neither changes at an
# edge at which it is read: no hold check. Their setup stays timed.
set_false_path -hold -from [get_ports {id_h_i* provision_en_i}]
