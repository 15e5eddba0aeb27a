--top-module tb_sequencer
--timescale 1ns/1ps
-GPROG_DEPTH=128
-GMAX_VOTES=1023
rtl/puf_pkg.sv
rtl/puf_sequencer.sv
-f rtl/checkers/checkers.f
tests/tb/unit/sequencer/tb_sequencer.sv
