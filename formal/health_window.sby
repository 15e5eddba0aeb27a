# puf_health_window: k-induction of its proof properties at DATA_W 32 (proportion)
# and 1 (screen rate), window sizes 2^4 .. 2^16 steps (free, legal, stable while enabled).
[tasks]
d32
d1

[options]
mode prove
# The base case spans reset and the pipeline; the induction closes in 2
# steps, once the stage-1 register holds a real step.
depth 6

[engines]
smtbmc yices

[script]
d32: read_slang -D FORMAL -G DATA_W=32 --top puf_health_window -f files.f
d1: read_slang -D FORMAL -G DATA_W=1 --top puf_health_window -f files.f
prep -top puf_health_window

# The bind file names every unit with a property module, so every proof
# reads them all.
[file files.f]
puf_health_pkg.sv
puf_health_host_if.sv
puf_health_csr.sv
puf_health_tap.sv
puf_health_run.sv
puf_health_window.sv
puf_health_group.sv
puf_health_alarm.sv
puf_health.sv
puf_health_cfg_prop.sv
puf_health_alarm_prop.sv
puf_health_window_prop.sv
puf_health_run_prop.sv
puf_health_group_prop.sv
puf_health_prop_bind.sv

# Paths are relative to formal/, where run_formal.py starts sby.
[files]
../rtl/health/puf_health_pkg.sv
../rtl/health/puf_health_host_if.sv
../rtl/health/puf_health_csr.sv
../rtl/health/puf_health_tap.sv
../rtl/health/puf_health_run.sv
../rtl/health/puf_health_window.sv
../rtl/health/puf_health_group.sv
../rtl/health/puf_health_alarm.sv
../rtl/health/puf_health.sv
../rtl/health/checkers/puf_health_cfg_prop.sv
../rtl/health/checkers/puf_health_alarm_prop.sv
../rtl/health/checkers/puf_health_window_prop.sv
../rtl/health/checkers/puf_health_run_prop.sv
../rtl/health/checkers/puf_health_group_prop.sv
../rtl/health/checkers/puf_health_prop_bind.sv
