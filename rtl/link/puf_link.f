rtl/puf_sync_2ff.sv
rtl/puf_ram_1r1w.sv
rtl/link/puf_link_pkg.sv
rtl/link/puf_link_host_if.sv
rtl/link/puf_link_csr.sv
rtl/link/puf_link_line.sv
rtl/link/puf_link_rx.sv
rtl/link/puf_link_tx.sv
rtl/link/puf_link_arq.sv
rtl/link/puf_link_txbuf.sv
rtl/link/puf_link_rxbuf.sv
rtl/link/puf_link.sv
