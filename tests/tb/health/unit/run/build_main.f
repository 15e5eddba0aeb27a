--timescale 1ns/1ps
--top-module tb_health_run
rtl/health/puf_health_pkg.sv
rtl/health/puf_health_run.sv
rtl/health/checkers/puf_health_run_chk.sv
rtl/health/checkers/puf_health_run_prop.sv
rtl/health/checkers/puf_health_bind.sv
rtl/health/checkers/puf_health_prop_bind.sv
tests/tb/health/unit/run/tb_health_run.sv
tests/model/health/health_model.c
tests/model/health/health_unit_dpi.c
