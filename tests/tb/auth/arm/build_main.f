--timescale 1ns/1ps
--top-module tb_auth_arm
--output-split 20000
--output-split-cfuncs 1000
-CFLAGS -O0
-f rtl/auth/puf_auth.f
-f rtl/auth/checkers/checkers.f
-f rtl/sha256/checkers/checkers.f
tests/tb/auth/arm/tb_auth_arm.sv
tests/model/auth/auth_ref.c
tests/model/auth/auth_dpi.c
