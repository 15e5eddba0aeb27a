--timescale 1ns/1ps
--top-module tb_eval_ctrl
-GEVAL_CYCLES=8
rtl/puf_pkg.sv
rtl/puf_eval_ctrl.sv
rtl/checkers/puf_eval_ctrl_chk.sv
rtl/checkers/puf_bind.sv
tests/tb/common/puf_sync_2ff_sim.sv
tests/tb/unit/eval_ctrl/tb_eval_ctrl.sv
