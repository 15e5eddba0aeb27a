--timescale 1ns/1ps
--top-module tb_health_window
-GDATA_W=1
rtl/health/puf_health_pkg.sv
rtl/health/puf_health_window.sv
rtl/health/checkers/puf_health_window_chk.sv
rtl/health/checkers/puf_health_window_prop.sv
rtl/health/checkers/puf_health_bind.sv
rtl/health/checkers/puf_health_prop_bind.sv
tests/tb/health/unit/window/tb_health_window.sv
tests/model/health/health_model.c
tests/model/health/health_unit_dpi.c
