--top-module tb_selftest
--timescale 1ns/1ps
-GEVAL_CYCLES=7
rtl/puf_pkg.sv
rtl/selftest/puf_selftest_pkg.sv
rtl/puf_ram_1r1w.sv
rtl/puf_eval_ctrl.sv
rtl/selftest/puf_selftest_host_if.sv
rtl/selftest/puf_selftest_csr.sv
rtl/selftest/puf_selftest_lfsr.sv
rtl/selftest/puf_selftest_seq.sv
rtl/selftest/puf_selftest_count.sv
rtl/selftest/puf_selftest_mux.sv
rtl/selftest/puf_selftest.sv
-f rtl/selftest/checkers/checkers.f
tests/tb/common/puf_sync_2ff_sim.sv
tests/tb/top/tb_top_pkg.sv
tests/tb/top/tb_wb_master.sv
tests/tb/top/tb_puf_macro.sv
tests/tb/selftest/common/tb_st_pkg.sv
tests/tb/selftest/common/tb_st_macro.sv
tests/tb/selftest/top/tb_selftest.sv
tests/model/puf_model.c
tests/model/puf_dpi.c
tests/model/selftest/st_fault.c
tests/model/selftest/st_model.c
tests/model/selftest/st_dpi.c
-LDFLAGS -lm
