rtl/selftest/checkers/puf_selftest_top_chk.sv
rtl/selftest/checkers/puf_selftest_seq_chk.sv
rtl/selftest/checkers/puf_selftest_host_if_chk.sv
rtl/selftest/checkers/puf_selftest_csr_chk.sv
rtl/selftest/checkers/puf_selftest_count_chk.sv
rtl/selftest/checkers/puf_selftest_bind.sv
