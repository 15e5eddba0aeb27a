# Timing constraints of puf_selftest for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (specification section 14).
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Host and reset inputs: 30 % of the period is taken outside the block.
set host_inputs [list wb_cyc_i wb_stb_i wb_we_i wb_adr_i* wb_dat_i* wb_sel_i* rst_ni]
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports $host_inputs]

# The controller's macro outputs come from its flops; 30 % is taken by its
# clock-to-output and wiring. They pass the multiplexer (one AND-OR level) to
# the macro inputs, which leave 30 % to the macro's setup and wiring.
set_input_delay [expr {0.3 * $clk_period}] -clock clk \
    [get_ports {ctrl_challenge_i* ctrl_delay_sel_i ctrl_launch_i}]
set_output_delay [expr {0.3 * $clk_period}] -clock clk \
    [get_ports {puf_challenge_o* puf_delay_sel_o puf_launch_o}]

# The strap is static from reset on; it is timed as a host input.
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports selftest_auto_i]

# Every other output is a flop (wb_stall_o a decode of the request).
set_output_delay [expr {0.3 * $clk_period}] -clock clk \
    [get_ports {wb_dat_o* wb_ack_o wb_err_o wb_stall_o irq_o}]
set_output_delay [expr {0.3 * $clk_period}] -clock clk \
    [get_ports {selftest_busy_o selftest_pass_o selftest_fail_o}]

# The macro's r1..r3 and done are asynchronous to clk_i and reach only the
# first flop of a two-flop synchronizer: no synchronous timing relation exists.
set_input_delay 0 -clock clk [get_ports {puf_r1_i puf_r2_i puf_r3_i puf_done_i}]
set_false_path -from [get_ports {puf_r1_i puf_r2_i puf_r3_i puf_done_i}]
