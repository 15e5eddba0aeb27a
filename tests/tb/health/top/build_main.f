--top-module tb_health
--timescale 1ns/1ps
-f rtl/health/puf_health.f
-f rtl/health/checkers/checkers.f
tests/tb/top/tb_top_pkg.sv
tests/tb/top/tb_wb_master.sv
tests/tb/health/common/tb_health_pkg.sv
tests/tb/health/common/tb_health_check.sv
tests/tb/health/common/tb_health_env.sv
tests/tb/health/top/tb_health.sv
tests/model/health/health_model.c
tests/model/health/health_dpi.c
