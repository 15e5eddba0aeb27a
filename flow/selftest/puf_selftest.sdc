# Timing constraints of puf_selftest for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (specification section 14).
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

# The strap is static from reset on; it is timed as a host input.
constrain_inputs $host_in_max $in_min [list selftest_auto_i]

# Macro port budget (the controller's flow/sojourn_puf.sdc and section 17).
# The controller's macro outputs are flops that reach these ports by 20 % of
# the period. They pass the multiplexer (one AND-OR level) to the macro
# inputs, which every source (the controller's or this block's own flops)
# reaches by 40 %: 20 % less the uncertainty is this block's share of the
# controller's path.
set ctrl_in_max [expr {0.2 * $clk_period}]
constrain_inputs $ctrl_in_max $in_min [list ctrl_challenge_i* ctrl_delay_sel_i ctrl_launch_i]
constrain_outputs $block_out_max $out_min [list puf_challenge_o* puf_delay_sel_o puf_launch_o]

# The flags are flops that the authentication sequencer takes.
constrain_outputs $block_out_max $out_min [list selftest_busy_o selftest_pass_o selftest_fail_o]

# The macro's r1..r3 and done are asynchronous to clk_i and reach only the
# first flop of a two-flop synchronizer, so no clocked relation and no hold
# check apply; the bounds are on the data path only. done reaches the first
# synchronizer flop within 25 % of the period from its port, so that launch
# out, the wiring both ways and done back fit in the one period that the
# return to zero leaves beside the macro's own one. The capture reads r1..r3
# one period after the first synchronized done, so their wires to the
# synchronizers are bounded by one period less margin; the integrator keeps
# the wiring outside the block within the budgets of section 17.
set done_in_max [expr {0.25 * $clk_period}]
set macro_outputs [get_ports {puf_r1_i puf_r2_i puf_r3_i puf_done_i}]
set_input_delay 0 -clock clk $macro_outputs
set_max_delay -ignore_clock_latency [expr {$clk_period - 500}] -from [get_ports {puf_r1_i puf_r2_i puf_r3_i}] -to [all_registers]
set_max_delay -ignore_clock_latency $done_in_max -from [get_ports puf_done_i] -to [all_registers]
set_false_path -hold -from $macro_outputs
