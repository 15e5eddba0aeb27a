// Attaches the bound checker modules to every instance of the puf_link units.
// Compiled for simulation and formal only, never for synthesis.
bind puf_link puf_link_top_chk u_top_chk (
    .csr_all_en   (csr_all_en),
    .csr_all_route(csr_all_route),
    .tx_run       (u_tx.tx_run_q),
    .arq_busy     (u_arq.arq_state_q != 2'd0),
    .txb_all_busy (txb_all_busy),
    .*
);
bind puf_link_host_if puf_link_host_if_chk u_host_if_chk (.*);
bind puf_link_csr puf_link_csr_chk u_csr_chk (.*);
bind puf_link_line puf_link_line_chk u_line_chk (.*);
bind puf_link_tx puf_link_tx_chk u_tx_chk (.*);
bind puf_link_rx puf_link_rx_chk u_rx_chk (.*);
bind puf_link_arq puf_link_arq_chk u_arq_chk (
    .arq_wait_kind_q(2'(arq_wait_kind_q)),
    .*
);
bind puf_link_txbuf puf_link_txbuf_chk #(.MAX_PAYLOAD(MAX_PAYLOAD)) u_txbuf_chk (.*);
bind puf_link_rxbuf puf_link_rxbuf_chk u_rxbuf_chk (.*);
