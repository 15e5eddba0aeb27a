`verilator_config
// Coverage builds (tests/run_benches.py): the design is instrumented, the
// benches, models and bound checkers are not. Verilator 5.052's expression
// coverage also stops on the benches' queue literals.
coverage_off -file "*tests/tb/*"
coverage_off -file "*/checkers/*"
