--timescale 1ns/1ps
--top-module tb_tlri
-GMAX_VOTES=7
rtl/puf_pkg.sv
rtl/puf_tlri.sv
rtl/checkers/puf_tlri_chk.sv
rtl/checkers/puf_bind.sv
tests/tb/unit/tlri/tb_tlri.sv
