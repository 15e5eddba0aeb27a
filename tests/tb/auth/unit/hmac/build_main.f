--timescale 1ns/1ps
--top-module tb_auth_hmac
rtl/sha256/puf_sha256_pkg.sv
rtl/sha256/puf_sha256.sv
rtl/auth/puf_auth_pkg.sv
rtl/auth/puf_auth_hmac.sv
rtl/sha256/checkers/puf_sha256_chk.sv
rtl/sha256/checkers/puf_sha256_bind.sv
rtl/auth/checkers/puf_auth_hmac_chk.sv
tests/tb/auth/unit/hmac/tb_auth_hmac_bind.sv
tests/tb/auth/unit/hmac/tb_auth_hmac.sv
tests/model/auth/auth_ref.c
tests/model/auth/auth_dpi.c
