# Timing constraints of puf_link for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (specification section 13).
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Host and client stream inputs: 30 % of the period is taken outside the
# block (the client drives its streams from flops on the same clock).
set host_inputs [list wb_cyc_i wb_stb_i wb_we_i wb_adr_i* wb_dat_i* wb_sel_i* rst_ni]
set client_inputs [list cli_tx_valid_i cli_tx_data_i* cli_tx_last_i cli_rx_ready_i]
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports $host_inputs]
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports $client_inputs]

# The wire is asynchronous and enters only the two-flop synchronizer, whose
# first flop may go metastable by design; the delay keeps the port
# constrained like the others without a false path.
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports link_rx_i]

# Outputs are flops, or (client stream ready, valid, data, last) one gate
# level from flops; wb_stall_o is a constant. 30 % is left outside.
set_output_delay [expr {0.3 * $clk_period}] -clock clk \
    [get_ports {wb_dat_o* wb_ack_o wb_err_o wb_stall_o irq_o link_tx_o link_oe_o \
                cli_tx_ready_o cli_tx_done_o cli_tx_status_o* cli_rx_valid_o cli_rx_data_o* \
                cli_rx_last_o}]
