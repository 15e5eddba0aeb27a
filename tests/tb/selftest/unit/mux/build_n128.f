--top-module tb_st_mux
--timescale 1ns/1ps
-GN_STAGES=128
rtl/puf_pkg.sv
rtl/selftest/puf_selftest_pkg.sv
rtl/selftest/puf_selftest_mux.sv
tests/tb/selftest/unit/mux/tb_st_mux.sv
