rtl/link/checkers/puf_link_top_chk.sv
rtl/link/checkers/puf_link_host_if_chk.sv
rtl/link/checkers/puf_link_csr_chk.sv
rtl/link/checkers/puf_link_line_chk.sv
rtl/link/checkers/puf_link_tx_chk.sv
rtl/link/checkers/puf_link_rx_chk.sv
rtl/link/checkers/puf_link_arq_chk.sv
rtl/link/checkers/puf_link_txbuf_chk.sv
rtl/link/checkers/puf_link_rxbuf_chk.sv
rtl/link/checkers/puf_link_bind.sv
