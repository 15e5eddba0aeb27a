--timescale 1ns/1ps
--top-module tb_keygen
-GREP_LEN=15
-f rtl/keygen/puf_keygen.f
-f rtl/keygen/checkers/checkers.f
tests/tb/top/tb_top_pkg.sv
tests/tb/top/tb_wb_master.sv
tests/tb/keygen/common/tb_kg_pkg.sv
tests/tb/keygen/top/tb_kg_stream_src.sv
tests/tb/keygen/top/tb_kg_zero_fsm.sv
tests/tb/keygen/top/tb_kg_zero_rep.sv
tests/tb/keygen/top/tb_kg_zero_sha.sv
tests/tb/keygen/top/tb_kg_zero_enc.sv
tests/tb/keygen/top/tb_kg_zero_kdf.sv
tests/tb/keygen/top/tb_kg_zero_bind.sv
tests/tb/keygen/top/tb_keygen.sv
tests/model/keygen/kg_model.c
tests/model/keygen/kg_dpi.c
