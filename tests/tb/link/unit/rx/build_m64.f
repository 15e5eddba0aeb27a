--top-module tb_link_rx_unit
--timescale 1ns/1ps
-GMAX_PAYLOAD=64
rtl/link/puf_link_pkg.sv
rtl/link/puf_link_rx.sv
tests/tb/top/tb_top_pkg.sv
tests/tb/link/common/tb_link_pkg.sv
tests/tb/link/unit/rx/tb_link_rx_unit.sv
