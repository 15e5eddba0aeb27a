--timescale 1ns/1ps
--top-module tb_auth_pair
--output-split 20000
--output-split-cfuncs 1000
-CFLAGS -O0
-f rtl/auth/puf_auth.f
-f rtl/auth/checkers/checkers.f
-f rtl/sha256/checkers/checkers.f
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
tests/tb/link/common/tb_link_pkg.sv
tests/tb/link/common/tb_link_line.sv
tests/tb/link/common/tb_link_enc.sv
tests/tb/link/common/tb_link_dec.sv
tests/tb/auth/pair/tb_auth_pair_wb.sv
tests/tb/auth/pair/tb_auth_pair_port.sv
tests/tb/auth/pair/tb_auth_pair.sv
tests/model/auth/auth_ref.c
tests/model/auth/auth_dpi.c
