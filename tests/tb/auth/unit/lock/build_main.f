--timescale 1ns/1ps
--top-module tb_auth_lock
rtl/auth/puf_auth_pkg.sv
rtl/auth/puf_auth_lock.sv
tests/tb/auth/unit/lock/tb_auth_lock.sv
tests/model/auth/auth_ref.c
tests/model/auth/auth_dpi.c
