`verilator_config
// Lint of puf_selftest alone: it compiles the controller's shared package for
// puf_eval_ctrl, whose result struct and error codes it uses; the package's
// other definitions (opcodes, register map, vote modes) belong to the
// controller, which uses them all, and stay unused here.
lint_off -rule UNUSEDPARAM -file "*rtl/puf_pkg.sv"
