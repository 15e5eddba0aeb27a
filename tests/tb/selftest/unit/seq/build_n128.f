--top-module tb_st_seq
--timescale 1ns/1ps
-GN_STAGES=128
-GEVAL_CYCLES=7
rtl/puf_pkg.sv
rtl/selftest/puf_selftest_pkg.sv
rtl/selftest/puf_selftest_seq.sv
rtl/selftest/checkers/puf_selftest_seq_chk.sv
tests/tb/common/puf_sync_2ff_sim.sv
tests/tb/selftest/common/tb_st_pkg.sv
tests/tb/selftest/unit/seq/tb_st_seq.sv
tests/tb/selftest/unit/seq/tb_st_seq_bind.sv
tests/model/puf_model.c
tests/model/selftest/st_fault.c
tests/model/selftest/st_model.c
tests/model/selftest/st_dpi.c
-LDFLAGS -lm
