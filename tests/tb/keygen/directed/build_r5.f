--timescale 1ns/1ps
--top-module tb_kg_directed
-GREP_LEN=5
-f rtl/keygen/puf_keygen.f
-f rtl/keygen/checkers/checkers.f
tests/tb/keygen/common/tb_kg_pkg.sv
tests/tb/keygen/directed/tb_kg_directed.sv
tests/model/keygen/kg_model.c
tests/model/keygen/kg_dpi.c
