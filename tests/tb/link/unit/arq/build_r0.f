--top-module tb_link_arq_unit
--timescale 1ns/1ps
-GMAX_PAYLOAD=64
-GROLE=0
rtl/link/puf_link_pkg.sv
rtl/link/puf_link_arq.sv
tests/tb/top/tb_top_pkg.sv
tests/tb/link/common/tb_link_pkg.sv
tests/tb/link/unit/arq/tb_link_arq_unit.sv
