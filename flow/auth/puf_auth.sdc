# Timing constraints of puf_auth for the OpenROAD flow on ASAP7 (units: ps).
# 400 MHz single clock (authentication specification section 13).
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Host, link client, key port, rng stream, condition and reset inputs: 30 %
# of the period is taken outside the block (the link, the key generator, the
# health monitor and the self-test drive them from flops; id_h_i and
# provision_en_i are fuse or tie levels).
set host_inputs [list wb_cyc_i wb_stb_i wb_we_i wb_adr_i* wb_dat_i* wb_sel_i* rst_ni]
set link_inputs [list lnk_tx_ready_i lnk_tx_done_i lnk_tx_status_i* \
                   lnk_rx_valid_i lnk_rx_data_i* lnk_rx_last_i]
set block_inputs [list key_valid_i key_i* rng_valid_i rng_data_i* alarm_i \
                    selftest_fail_i provision_en_i id_h_i* sk_ack_i]
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports $host_inputs]
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports $link_inputs]
set_input_delay [expr {0.3 * $clk_period}] -clock clk [get_ports $block_inputs]

# Every output is a flop or decoded from flops (wb_stall_o a constant); 30 %
# is left outside.
set_output_delay [expr {0.3 * $clk_period}] -clock clk \
    [get_ports {wb_dat_o* wb_ack_o wb_err_o wb_stall_o irq_o lnk_tx_valid_o lnk_tx_data_o* \
                  lnk_tx_last_o lnk_rx_ready_o key_ack_o rng_ready_o sk_valid_o sk_o*}]
