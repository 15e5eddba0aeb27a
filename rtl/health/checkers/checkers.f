rtl/health/checkers/puf_health_host_if_chk.sv
rtl/health/checkers/puf_health_csr_chk.sv
rtl/health/checkers/puf_health_tap_chk.sv
rtl/health/checkers/puf_health_run_chk.sv
rtl/health/checkers/puf_health_window_chk.sv
rtl/health/checkers/puf_health_group_chk.sv
rtl/health/checkers/puf_health_alarm_chk.sv
rtl/health/checkers/puf_health_top_chk.sv
rtl/health/checkers/puf_health_bind.sv
rtl/health/checkers/puf_health_cfg_prop.sv
rtl/health/checkers/puf_health_alarm_prop.sv
rtl/health/checkers/puf_health_window_prop.sv
rtl/health/checkers/puf_health_run_prop.sv
rtl/health/checkers/puf_health_group_prop.sv
rtl/health/checkers/puf_health_prop_bind.sv
