--top-module tb_stage
--timescale 1ns/1ps
-GN_STAGES=36
-GMAX_VOTES=9
-GEVAL_CYCLES=15
rtl/puf_pkg.sv
rtl/puf_stage_ctrl.sv
rtl/puf_lfsr.sv
rtl/puf_mixer.sv
rtl/puf_tlri.sv
-f rtl/checkers/checkers.f
tests/tb/unit/stage_ctrl/stage_wrap.sv
tests/tb/unit/stage_ctrl/tb_stage.sv
