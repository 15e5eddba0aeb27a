rtl/puf_pkg.sv
rtl/selftest/puf_selftest_pkg.sv
rtl/puf_sync_2ff.sv
rtl/puf_ram_1r1w.sv
rtl/puf_eval_ctrl.sv
rtl/selftest/puf_selftest_host_if.sv
rtl/selftest/puf_selftest_csr.sv
rtl/selftest/puf_selftest_lfsr.sv
rtl/selftest/puf_selftest_seq.sv
rtl/selftest/puf_selftest_count.sv
rtl/selftest/puf_selftest_mux.sv
rtl/selftest/puf_selftest.sv
