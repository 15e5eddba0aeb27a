--timescale 1ns/1ps
--top-module tb_kg_sha256
rtl/sha256/puf_sha256_pkg.sv
rtl/keygen/puf_keygen_pkg.sv
rtl/sha256/puf_sha256.sv
rtl/sha256/checkers/puf_sha256_chk.sv
rtl/sha256/checkers/puf_sha256_bind.sv
tests/tb/keygen/common/tb_kg_pkg.sv
tests/tb/keygen/unit/sha256/tb_kg_sha256.sv
tests/model/keygen/kg_model.c
tests/model/keygen/kg_dpi.c
