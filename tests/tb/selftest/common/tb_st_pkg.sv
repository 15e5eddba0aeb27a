// puf_selftest bench definitions: the DPI entry points of the self-test
// model and its macro fault layer, the fault knobs of the macro model.
package tb_st_pkg;

  import "DPI-C" function chandle st_dpi_macro_new(
    input int n,
    input longint chip_seed,
    input longint noise_seed,
    input real sigma_noise
  );
  import "DPI-C" function void st_dpi_macro_fault(
    input chandle h,
    input int dead_stage,
    input int dead_value,
    input int swap_r23,
    input int stuck_r2,
    input int stuck_r3,
    input int stuck_dsel,
    input real offset_r1,
    input real offset_all
  );
  import "DPI-C" function void st_dpi_macro_eval(
    input chandle h,
    input bit [127:0] chal,
    input int dsel,
    output bit healthy_r1,
    output bit healthy_r2,
    output bit healthy_r3,
    output bit faulty_r1,
    output bit faulty_r2,
    output bit faulty_r3
  );
  import "DPI-C" function void st_dpi_macro_free(input chandle h);

  import "DPI-C" function chandle st_dpi_model_new(
    input int n,
    input int eval_cycles
  );
  import "DPI-C" function int st_dpi_cfg_write(
    input chandle h,
    input int adr,
    input int data
  );
  import "DPI-C" function int st_dpi_cfg_read(
    input chandle h,
    input int adr
  );
  import "DPI-C" function void st_dpi_cfg_reset(input chandle h);
  import "DPI-C" function void st_dpi_model_macro(
    input chandle h,
    input longint chip_seed,
    input longint noise_seed,
    input real sigma,
    input int dead_stage,
    input int dead_value,
    input int swap_r23,
    input int stuck_r2,
    input int stuck_r3,
    input int stuck_dsel,
    input real offset_r1,
    input real offset_all
  );
  import "DPI-C" function void st_dpi_clear_latency(
    input chandle h,
    input int default_k
  );
  import "DPI-C" function void st_dpi_set_latency(
    input chandle h,
    input int index,
    input int k
  );
  import "DPI-C" function void st_dpi_set_events(
    input chandle h,
    input int acquire_edge,
    input int abort_cycle,
    input int conflict_cycle,
    input int done_stuck_at_start,
    input int pre_draws,
    input int done_stays_high
  );
  import "DPI-C" function void st_dpi_run(input chandle h);
  import "DPI-C" function int st_dpi_num_evals(input chandle h);
  import "DPI-C" function void st_dpi_eval_chal(
    input chandle h,
    input int j,
    output bit [127:0] chal
  );
  import "DPI-C" function int st_dpi_eval_dsel(
    input chandle h,
    input int j
  );
  import "DPI-C" function int st_dpi_eval_test(
    input chandle h,
    input int j
  );
  import "DPI-C" function int st_dpi_eval_field(
    input chandle h,
    input int j,
    input int what
  );
  import "DPI-C" function int st_dpi_result(
    input chandle h,
    input int what
  );
  import "DPI-C" function longint st_dpi_time(
    input chandle h,
    input int what,
    input int j
  );
  import "DPI-C" function int st_dpi_reg(
    input chandle h,
    input int adr
  );
  import "DPI-C" function void st_dpi_model_free(input chandle h);

  // st_dpi_result selectors.
  localparam int RES_ERR = 0;
  localparam int RES_ERR_TEST = 1;
  localparam int RES_EVAL_COUNT = 2;
  localparam int RES_PASS = 3;
  localparam int RES_FAIL = 4;
  localparam int RES_BLOCKED = 5;
  localparam int RES_CAUSE = 6;
  localparam int RES_LAUNCHES = 7;
  localparam int RES_MAX_PERIOD = 8;
  // st_dpi_time selectors.
  localparam int TIME_LAUNCH = 0;
  localparam int TIME_VALID = 1;
  localparam int TIME_LATCH = 2;
  localparam int TIME_END = 3;

  // Register offsets (puf_selftest specification, section 11.2).
  localparam bit [11:0] ST_ID = 12'h000;
  localparam bit [11:0] ST_PARAM = 12'h004;
  localparam bit [11:0] ST_CTRL = 12'h010;
  localparam bit [11:0] ST_STATUS = 12'h014;
  localparam bit [11:0] ST_IRQ_STATUS = 12'h018;
  localparam bit [11:0] ST_IRQ_ENABLE = 12'h01C;
  localparam bit [11:0] ST_TEST_EN = 12'h020;
  localparam bit [11:0] ST_EVAL_COUNT = 12'h024;
  localparam bit [11:0] ST_SEED0 = 12'h030;
  localparam bit [11:0] ST_TIMING_CFG = 12'h040;
  localparam bit [11:0] ST_BIAS_CFG = 12'h044;
  localparam bit [11:0] ST_BIAS_LIMIT = 12'h048;
  localparam bit [11:0] ST_CONS_CFG = 12'h04C;
  localparam bit [11:0] ST_CONS_LIMIT = 12'h050;
  localparam bit [11:0] ST_DELAY_CFG = 12'h054;
  localparam bit [11:0] ST_DELAY_LIMIT = 12'h058;
  localparam bit [11:0] ST_STAGE_CFG = 12'h05C;
  localparam bit [11:0] ST_TIMING_COUNT = 12'h060;
  localparam bit [11:0] ST_BIAS_COUNT = 12'h064;
  localparam bit [11:0] ST_CONS_COUNT = 12'h068;
  localparam bit [11:0] ST_DELAY_COUNT = 12'h06C;
  localparam bit [11:0] ST_STAGE_COUNT = 12'h070;
  localparam bit [11:0] ST_RESULT = 12'h800;
  localparam bit [31:0] ST_ID_VALUE = 32'h5354_0100;

  // Test indices and error codes (sections 5.4 and 8).
  localparam int TEST_TIMING = 0;
  localparam int TEST_BIAS = 1;
  localparam int TEST_CONS = 2;
  localparam int TEST_DELAY = 3;
  localparam int TEST_STAGE = 4;
  localparam int TEST_NONE = 7;
  localparam int ERR_NONE = 0;
  localparam int ERR_TIMEOUT = 1;
  localparam int ERR_STUCK = 2;
  localparam int ERR_CONFLICT = 3;
  localparam int ERR_ABORTED = 4;

  // Done latency codes of the macro model's launch record.
  localparam int ST_DONE_NEVER = -1;
  localparam int ST_DONE_STUCK = -2;

  // Macro faults: -1 (or 0) in a field is that fault off.
  typedef struct {
    int  dead_stage;       // this challenge bit has no effect
    int  dead_value;       // the value the dead stage acts on
    bit  swap_r23;         // r2 and r3 swapped
    int  stuck_r2;         // r2 stuck at this value
    int  stuck_r3;         // r3 stuck at this value
    int  stuck_dsel;       // delay select stuck (0: 10, 1: 12)
    real offset_r1;        // input offset of arbiter 1
    real offset_all;       // offset seen by all three arbiters
    int  done_late_ps;     // done rises this much later
    int  done_never_from;  // from this launch on done never rises
    int  done_stuck_from;  // done stays high from before this launch on
  } st_fault_cfg_t;

  function automatic st_fault_cfg_t st_fault_none();
    st_fault_cfg_t cfg;
    cfg.dead_stage = -1;
    cfg.dead_value = 0;
    cfg.swap_r23 = 1'b0;
    cfg.stuck_r2 = -1;
    cfg.stuck_r3 = -1;
    cfg.stuck_dsel = -1;
    cfg.offset_r1 = 0.0;
    cfg.offset_all = 0.0;
    cfg.done_late_ps = 0;
    cfg.done_never_from = -1;
    cfg.done_stuck_from = -1;
    return cfg;
  endfunction

endpackage
