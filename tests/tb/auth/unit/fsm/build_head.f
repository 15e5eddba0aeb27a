--timescale 1ns/1ps
--top-module tb_auth_fsm
-GROLE=0
rtl/auth/puf_auth_pkg.sv
rtl/auth/puf_auth_fsm.sv
rtl/auth/checkers/puf_auth_fsm_chk.sv
tests/tb/auth/unit/fsm/tb_auth_fsm_bind.sv
tests/tb/auth/unit/fsm/tb_auth_fsm.sv
tests/model/auth/auth_ref.c
tests/model/auth/auth_dpi.c
