# Timing constraints of sojourn_puf for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (specification section 14).
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets (specification section 15). The host bus and the reset
# synchronizer take 30 % of the period outside the block in each direction.
# Ports wired to another block of this project or to the macro share the
# period: a driver's flops must reach the port by 40 % (its output delay is
# 60 %), so the receiver may take the other 60 % (its input delay is 40 %).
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

set host_inputs [list wb_cyc_i wb_stb_i wb_we_i wb_adr_i* wb_dat_i* wb_sel_i* rst_ni]
set_input_delay -max $host_in_max -clock clk [get_ports $host_inputs]
set_input_delay -min $in_min -clock clk [get_ports $host_inputs]
set_output_delay -max $host_out_max -clock clk [get_ports {wb_dat_o* wb_ack_o wb_err_o wb_stall_o irq_o}]
set_output_delay -min $out_min -clock clk [get_ports {wb_dat_o* wb_ack_o wb_err_o wb_stall_o irq_o}]

# The response stream's ready comes from the key generator's flops; the
# stream and the event port are driven from flops.
set_input_delay -max $block_in_max -clock clk [get_ports resp_ready_i]
set_input_delay -min $in_min -clock clk [get_ports resp_ready_i]
set block_outputs [list resp_valid_o resp_data_o* resp_last_o evt_valid_o evt_reliable_o evt_stage2_o]
set_output_delay -max $block_out_max -clock clk [get_ports $block_outputs]
set_output_delay -min $out_min -clock clk [get_ports $block_outputs]

# Macro port budget (specification sections 4 and 15). The macro inputs are
# flops that reach their ports by 20 % of the period, so that the self-test's
# multiplexer still delivers them to the macro by 40 %: a challenge settles at
# the macro at most that long after the edge at which launch, one period
# later, leaves its flop. done reaches the first synchronizer flop within 25 %
# of the period from its port, so that launch out, the wiring both ways and
# done back fit in the one period that the return to zero leaves beside the
# macro's own one. The macro's r1..r3 and done are asynchronous to clk_i and
# reach only the first flop of a two-flop synchronizer, so no clocked relation
# and no hold check apply to them; the bounds are on the data path only. The
# capture reads r1..r3 one period after the first synchronized done, so their
# wires to the synchronizers are bounded by one period less margin; the
# integrator keeps the wiring outside the block within the budgets of
# section 15.
set macro_out_max [expr {0.8 * $clk_period}]
set done_in_max [expr {0.25 * $clk_period}]
set macro_inputs [list puf_challenge_o* puf_delay_sel_o puf_launch_o]
set_output_delay -max $macro_out_max -clock clk [get_ports $macro_inputs]
set_output_delay -min $out_min -clock clk [get_ports $macro_inputs]
set macro_outputs [get_ports {puf_r1_i puf_r2_i puf_r3_i puf_done_i}]
set_input_delay 0 -clock clk $macro_outputs
set_max_delay -ignore_clock_latency [expr {$clk_period - 500}] -from [get_ports {puf_r1_i puf_r2_i puf_r3_i}] -to [all_registers]
set_max_delay -ignore_clock_latency $done_in_max -from [get_ports puf_done_i] -to [all_registers]
set_false_path -hold -from $macro_outputs
