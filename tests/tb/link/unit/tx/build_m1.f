--top-module tb_link_tx_unit
--timescale 1ns/1ps
-GMAX_PAYLOAD=1
rtl/link/puf_link_pkg.sv
rtl/link/puf_link_tx.sv
tests/tb/top/tb_top_pkg.sv
tests/tb/link/common/tb_link_pkg.sv
tests/tb/link/unit/tx/tb_link_tx_unit.sv
