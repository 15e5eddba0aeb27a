--top-module tb_kg_ctrl
--timescale 1ns/1ps
-GREP_LEN=5
-GMAX_VOTES=1023
rtl/puf_pkg.sv
rtl/puf_host_if.sv
rtl/puf_csr.sv
rtl/puf_prog_mem.sv
rtl/puf_sequencer.sv
rtl/puf_stage_ctrl.sv
rtl/puf_lfsr.sv
rtl/puf_mixer.sv
rtl/puf_eval_ctrl.sv
rtl/puf_tlri.sv
rtl/puf_resp_asm.sv
rtl/puf_resp_fifo.sv
rtl/puf_resp_stream.sv
rtl/sojourn_puf.sv
-f rtl/checkers/checkers.f
tests/tb/common/puf_sync_2ff_sim.sv
-f rtl/keygen/puf_keygen.f
-f rtl/keygen/checkers/checkers.f
tests/tb/top/tb_top_pkg.sv
tests/tb/top/tb_wb_master.sv
tests/tb/top/tb_puf_macro.sv
tests/tb/keygen/common/tb_kg_pkg.sv
tests/tb/keygen/top/tb_kg_stream_src.sv
tests/tb/keygen/ctrl/tb_kg_ctrl.sv
tests/model/puf_model.c
tests/model/puf_dpi.c
tests/model/keygen/kg_model.c
tests/model/keygen/kg_dpi.c
-LDFLAGS -lm
