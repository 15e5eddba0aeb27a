--timescale 1ns/1ps
--top-module tb_kg_bch_chien
rtl/keygen/puf_keygen_pkg.sv
rtl/keygen/puf_kg_bch_chien.sv
rtl/keygen/checkers/puf_kg_bch_chien_chk.sv
rtl/keygen/checkers/puf_keygen_bind.sv
tests/tb/keygen/common/tb_kg_pkg.sv
tests/tb/keygen/unit/bch_chien/tb_kg_bch_chien.sv
tests/model/keygen/kg_model.c
tests/model/keygen/kg_dpi.c
tests/model/keygen/kg_unit_dpi.c
