--timescale 1ns/1ps
--top-module tb_lfsr_mixer
-GN_STAGES=128
rtl/puf_pkg.sv
rtl/puf_lfsr.sv
rtl/puf_mixer.sv
rtl/checkers/puf_lfsr_chk.sv
rtl/checkers/puf_mixer_chk.sv
rtl/checkers/puf_bind.sv
tests/tb/unit/lfsr_mixer/tb_lfsr_mixer.sv
