--top-module tb_host
--timescale 1ns/1ps
+define+HOST_EVAL_COUNT_PATH=tb_host.dut.u_csr.csr_eval_count_q
+define+HOST_RELIABLE_COUNT_PATH=tb_host.dut.u_csr.csr_reliable_count_q
-GN_STAGES=36
-GEVAL_CYCLES=15
-GMAX_VOTES=1023
-GPROG_DEPTH=128
-GRESP_FIFO_DEPTH=128
rtl/puf_pkg.sv
rtl/puf_ram_1r1w.sv
rtl/puf_host_if.sv
rtl/puf_csr.sv
rtl/puf_prog_mem.sv
-f rtl/checkers/checkers.f
tests/tb/unit/host/host_wrap.sv
tests/tb/unit/host/tb_host.sv
