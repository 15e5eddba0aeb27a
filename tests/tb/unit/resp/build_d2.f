--timescale 1ns/1ps
--top-module tb_resp
-GRESP_FIFO_DEPTH=2
rtl/puf_pkg.sv
rtl/puf_ram_1r1w.sv
rtl/puf_resp_asm.sv
rtl/puf_resp_fifo.sv
rtl/checkers/puf_resp_asm_chk.sv
rtl/checkers/puf_resp_fifo_chk.sv
rtl/checkers/puf_bind.sv
tests/tb/unit/resp/tb_resp.sv
