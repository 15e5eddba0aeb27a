--timescale 1ns/1ps
--top-module tb_kg_kdf
-GREP_LEN=15
rtl/sha256/puf_sha256_pkg.sv
rtl/keygen/puf_keygen_pkg.sv
rtl/sha256/puf_sha256.sv
rtl/keygen/puf_kg_kdf.sv
rtl/sha256/checkers/puf_sha256_chk.sv
rtl/keygen/checkers/puf_kg_kdf_chk.sv
rtl/keygen/checkers/puf_keygen_bind.sv
rtl/sha256/checkers/puf_sha256_bind.sv
tests/tb/keygen/common/tb_kg_pkg.sv
tests/tb/keygen/unit/kdf/tb_kg_kdf.sv
tests/model/keygen/kg_model.c
tests/model/keygen/kg_dpi.c
tests/model/keygen/kg_unit_dpi.c
