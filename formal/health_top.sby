# puf_health top: k-induction of every property module at once (the block has
# no parameters; every Wishbone, stream and event input free), with the units'
# configuration assumptions asserted (HEALTH_PROOF_TOP).


[options]
mode prove
# The unit properties need the pipelines filled from real inputs; the
# induction closes in 4 steps.
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D HEALTH_PROOF_TOP --top puf_health -f files.f
prep -top puf_health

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
