--top-module tb_link_single
--timescale 1ns/1ps
-CFLAGS -O0
-GMAX_PAYLOAD=64
-GROLE=0
+define+TB_LINK_REGS
+define+TB_LINK_HOST_ROUTE
+define+TB_LINK_ROUTE_IDLE
+define+TB_LINK_ROUTE_CLEAR
+define+TB_LINK_ROUTE_RACE_TX
+define+TB_LINK_ROUTE_PARTIAL_HOST
+define+TB_LINK_ROUTE_PARTIAL_CLIENT
+define+TB_LINK_IRQ
+define+TB_LINK_DISABLE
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
-f rtl/link/checkers/checkers.f
tests/tb/common/puf_sync_2ff_sim.sv
tests/tb/top/tb_top_pkg.sv
tests/tb/top/tb_wb_master.sv
tests/tb/link/common/tb_link_pkg.sv
tests/tb/link/common/tb_link_line.sv
tests/tb/link/common/tb_link_enc.sv
tests/tb/link/common/tb_link_dec.sv
tests/tb/link/common/tb_link_client.sv
tests/tb/link/line/tb_link_single.sv
