--timescale 1ns/1ps
--top-module tb_health_random
-f rtl/health/puf_health.f
-f rtl/health/checkers/checkers.f
tests/tb/health/common/tb_health_pkg.sv
tests/tb/health/common/tb_health_check.sv
tests/tb/health/random/tb_health_random.sv
tests/model/health/health_model.c
tests/model/health/health_dpi.c
