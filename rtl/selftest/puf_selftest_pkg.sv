// puf_selftest shared definitions: fixed widths, register map, reset values
// and legal ranges, and the packed structs that cross unit boundaries
// (specification sections 8, 11 and 15).
package puf_selftest_pkg;

  // Fixed widths, independent of the block parameters.
  localparam int unsigned ST_WORD_W = 32;  // host word
  localparam int unsigned ST_ADDR_W = 12;  // Wishbone byte address
  localparam int unsigned ST_COUNT_W = 13;  // counts and limits, 0 .. 4,096
  localparam int unsigned ST_SUM_W = 14;  // UNREL0 + MARGIN without wrap
  localparam int unsigned ST_LAT_W = 5;  // latency k, 2 .. 16
  localparam int unsigned ST_LOG2K_W = 4;  // LOG2_K fields
  localparam int unsigned ST_SAMPLE_W = 12;  // sample index p, 0 .. 4,095
  localparam int unsigned ST_EVALS_W = 24;  // EVAL_COUNT
  localparam int unsigned ST_SEED_W = 127;  // LFSR length
  localparam int unsigned ST_STAGE_W = 7;  // stage index, 0 .. 127
  localparam int unsigned ST_BYTE_W = 8;  // STAGE_COUNT fields
  localparam int unsigned ST_N_TESTS = 5;

  // Challenge generator: s(t) = s(t-127) ^ s(t-64), p(x) = x^127 + x^63 + 1.
  localparam int unsigned ST_LFSR_TAP = 63;

  // LOG2_K legal range (K = 16 .. 4,096).
  localparam logic [ST_LOG2K_W-1:0] ST_LOG2K_MIN = 4'd4;
  localparam logic [ST_LOG2K_W-1:0] ST_LOG2K_MAX = 4'd12;

  // Consecutive cycles with both launches low and done_s high that mark a
  // done stuck high (specification section 8).
  localparam int unsigned ST_STUCK_CYCLES = 4;
  localparam int unsigned ST_STUCK_W = 2;

  // Byte offsets of the register map (specification section 11.2).
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_ID = 12'h000;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_PARAM = 12'h004;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_CTRL = 12'h010;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_STATUS = 12'h014;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_IRQ_STATUS = 12'h018;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_IRQ_ENABLE = 12'h01C;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_TEST_EN = 12'h020;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_EVAL_COUNT = 12'h024;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_SEED0 = 12'h030;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_SEED1 = 12'h034;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_SEED2 = 12'h038;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_SEED3 = 12'h03C;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_TIMING_CFG = 12'h040;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_BIAS_CFG = 12'h044;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_BIAS_LIMIT = 12'h048;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_CONS_CFG = 12'h04C;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_CONS_LIMIT = 12'h050;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_DELAY_CFG = 12'h054;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_DELAY_LIMIT = 12'h058;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_STAGE_CFG = 12'h05C;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_TIMING_COUNT = 12'h060;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_BIAS_COUNT = 12'h064;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_CONS_COUNT = 12'h068;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_DELAY_COUNT = 12'h06C;
  localparam logic [ST_ADDR_W-1:0] ST_ADDR_STAGE_COUNT = 12'h070;
  // RESULT window: 0x800 + 4 i, i < N_STAGES.
  localparam int unsigned ST_ADDR_RESULT_BIT = 11;

  localparam logic [ST_WORD_W-1:0] ST_ID_VALUE = 32'h5354_0100;

  // CTRL bits.
  localparam int unsigned ST_CTRL_START_BIT = 0;
  localparam int unsigned ST_CTRL_ABORT_BIT = 1;

  // IRQ cause bits.
  localparam int unsigned ST_IRQ_DONE_BIT = 0;
  localparam int unsigned ST_IRQ_ERROR_BIT = 1;
  localparam int unsigned ST_IRQ_W = 2;

  // Test indices, in run order; the bit order of every per-test field.
  typedef enum logic [2:0] {
    ST_TEST_TIMING = 3'd0,
    ST_TEST_BIAS   = 3'd1,
    ST_TEST_CONS   = 3'd2,
    ST_TEST_DELAY  = 3'd3,
    ST_TEST_STAGE  = 3'd4,
    ST_TEST_NONE   = 3'd7
  } st_test_e;

  typedef enum logic [3:0] {
    ST_ERR_NONE          = 4'd0,
    ST_ERR_MACRO_TIMEOUT = 4'd1,
    ST_ERR_MACRO_STUCK   = 4'd2,
    ST_ERR_CONFLICT      = 4'd3,
    ST_ERR_ABORTED       = 4'd4
  } st_err_e;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_ACQUIRE = 3'd1,
    ST_RUN     = 3'd2,
    ST_DRAIN   = 3'd3,
    ST_RELEASE = 3'd4
  } st_state_e;

  // Register selected by a host access (RESULT is not a CSR).
  typedef enum logic [4:0] {
    ST_CSR_ID           = 5'd0,
    ST_CSR_PARAM        = 5'd1,
    ST_CSR_CTRL         = 5'd2,
    ST_CSR_STATUS       = 5'd3,
    ST_CSR_IRQ_STATUS   = 5'd4,
    ST_CSR_IRQ_ENABLE   = 5'd5,
    ST_CSR_TEST_EN      = 5'd6,
    ST_CSR_EVAL_COUNT   = 5'd7,
    ST_CSR_SEED0        = 5'd8,
    ST_CSR_SEED1        = 5'd9,
    ST_CSR_SEED2        = 5'd10,
    ST_CSR_SEED3        = 5'd11,
    ST_CSR_TIMING_CFG   = 5'd12,
    ST_CSR_BIAS_CFG     = 5'd13,
    ST_CSR_BIAS_LIMIT   = 5'd14,
    ST_CSR_CONS_CFG     = 5'd15,
    ST_CSR_CONS_LIMIT   = 5'd16,
    ST_CSR_DELAY_CFG    = 5'd17,
    ST_CSR_DELAY_LIMIT  = 5'd18,
    ST_CSR_STAGE_CFG    = 5'd19,
    ST_CSR_TIMING_COUNT = 5'd20,
    ST_CSR_BIAS_COUNT   = 5'd21,
    ST_CSR_CONS_COUNT   = 5'd22,
    ST_CSR_DELAY_COUNT  = 5'd23,
    ST_CSR_STAGE_COUNT  = 5'd24
  } st_csr_sel_e;

  // One bit per test, in the order of every per-test field.
  typedef struct packed {
    logic stage;   // [4]
    logic delay;   // [3]
    logic cons;    // [2]
    logic bias;    // [1]
    logic timing;  // [0]
  } st_tests_t;

  // The configuration of a run (specification section 11.2).
  typedef struct packed {
    st_tests_t             test_en;
    logic [ST_SEED_W-1:0]  seed;
    logic [ST_LOG2K_W-1:0] timing_log2k;
    logic [ST_LAT_W-1:0]   lat_min;
    logic [ST_LAT_W-1:0]   lat_max;
    logic [ST_LOG2K_W-1:0] bias_log2k;
    logic [ST_COUNT_W-1:0] bias_low;
    logic [ST_COUNT_W-1:0] bias_high;
    logic [ST_LOG2K_W-1:0] cons_log2k;
    logic [ST_COUNT_W-1:0] cons_max;
    logic [ST_LOG2K_W-1:0] delay_log2k;
    logic [ST_COUNT_W-1:0] delay_margin;
    logic [ST_COUNT_W-1:0] delay_low;
    logic [ST_COUNT_W-1:0] delay_high;
    logic [ST_LOG2K_W-1:0] stage_log2k;
    logic [ST_STAGE_W-1:0] stage_first;
    logic [ST_COUNT_W-1:0] stage_floor;
  } st_cfg_t;

  // What the counting unit needs to know of an evaluation it takes.
  typedef struct packed {
    st_test_e              test;
    logic                  dsel;        // delay select of the evaluation
    logic                  second;      // second evaluation of a challenge (DELAY, STAGE)
    logic [ST_STAGE_W-1:0] stage;       // STAGE: the stage i of the pair
    logic                  last_stage;  // STAGE: second evaluation of the stage's last pair
    logic                  last_test;   // last evaluation of its test
  } st_eval_tag_t;

  // The counts of specification section 11.2.
  typedef struct packed {
    logic [ST_LAT_W-1:0]   lat_min_seen;
    logic [ST_LAT_W-1:0]   lat_max_seen;
    logic [ST_COUNT_W-1:0] ones;
    logic [ST_COUNT_W-1:0] bad;
    logic [ST_COUNT_W-1:0] unrel0;
    logic [ST_COUNT_W-1:0] unrel1;
    logic [ST_BYTE_W-1:0]  stage_failed;
    logic [ST_BYTE_W-1:0]  stage_first_failed;
  } st_counts_t;

  // Sequencer state as the CSRs show it.
  typedef struct packed {
    logic      busy;          // selftest_busy_o
    logic      pass;
    logic      fail;
    logic      owner;
    st_err_e   err_code;
    st_test_e  err_test;
    logic      result_valid;  // the last run ended without error
    st_tests_t run_en;        // TEST_EN captured at the run's start
  } st_status_t;

  typedef struct packed {
    logic wr;
    logic rd;
    st_csr_sel_e sel;
    logic [ST_WORD_W-1:0] wdata;
  } st_csr_req_t;

  // Register views, as read and written.
  typedef struct packed {
    logic [2:0]            reserved_hi;  // [31:29]
    logic [ST_COUNT_W-1:0] high;         // [28:16]
    logic [2:0]            reserved_lo;  // [15:13]
    logic [ST_COUNT_W-1:0] low;          // [12:0]
  } st_limit_reg_t;

  typedef struct packed {
    logic [10:0]           reserved_hi;   // [31:21]
    logic [ST_LAT_W-1:0]   lat_max;       // [20:16]
    logic [2:0]            reserved_mid;  // [15:13]
    logic [ST_LAT_W-1:0]   lat_min;       // [12:8]
    logic [3:0]            reserved_lo;   // [7:4]
    logic [ST_LOG2K_W-1:0] log2k;         // [3:0]
  } st_timing_cfg_reg_t;

  typedef struct packed {
    logic [2:0]            reserved_hi;  // [31:29]
    logic [ST_COUNT_W-1:0] margin;       // [28:16]
    logic [11:0]           reserved_lo;  // [15:4]
    logic [ST_LOG2K_W-1:0] log2k;        // [3:0]
  } st_delay_cfg_reg_t;

  typedef struct packed {
    logic [2:0]            reserved_hi;   // [31:29]
    logic [ST_COUNT_W-1:0] floor;         // [28:16]
    logic                  reserved_mid;  // [15]
    logic [ST_STAGE_W-1:0] first;         // [14:8]
    logic [3:0]            reserved_lo;   // [7:4]
    logic [ST_LOG2K_W-1:0] log2k;         // [3:0]
  } st_stage_cfg_reg_t;

  typedef struct packed {
    logic [2:0] reserved_3;  // [31:29]
    st_tests_t  done;        // [28:24]
    logic [2:0] reserved_2;  // [23:21]
    st_tests_t  cause;       // [20:16]
    logic [4:0] reserved_1;  // [15:11]
    st_test_e   err_test;    // [10:8]
    st_err_e    err_code;    // [7:4]
    logic       owner;       // [3]
    logic       fail;        // [2]
    logic       pass;        // [1]
    logic       busy;        // [0]
  } st_status_reg_t;

  // RESULT[i] as stored in the result RAM and read by the host.
  typedef struct packed {
    logic [2:0]            reserved_hi;  // [31:29]
    logic [ST_COUNT_W-1:0] pairs;        // [28:16]
    logic [2:0]            reserved_lo;  // [15:13]
    logic [ST_COUNT_W-1:0] flips;        // [12:0]
  } st_result_word_t;

  // Reset values of the configuration (specification section 9).
  localparam st_tests_t ST_TEST_EN_RESET = 5'h1F;
  localparam logic [ST_SEED_W-1:0] ST_SEED_RESET = {
    31'h5CED_C834, 32'hF39C_C060, 32'h7F4A_7C15, 32'h9E37_79B9
  };
  localparam logic [ST_LOG2K_W-1:0] ST_TIMING_LOG2K_RESET = 4'd4;
  localparam logic [ST_LAT_W-1:0] ST_LAT_MIN_RESET = 5'd2;
  localparam logic [ST_LOG2K_W-1:0] ST_BIAS_LOG2K_RESET = 4'd10;
  localparam logic [ST_COUNT_W-1:0] ST_BIAS_LOW_RESET = 13'd256;
  localparam logic [ST_COUNT_W-1:0] ST_BIAS_HIGH_RESET = 13'd768;
  localparam logic [ST_LOG2K_W-1:0] ST_CONS_LOG2K_RESET = 4'd10;
  localparam logic [ST_COUNT_W-1:0] ST_CONS_MAX_RESET = 13'd0;
  localparam logic [ST_LOG2K_W-1:0] ST_DELAY_LOG2K_RESET = 4'd10;
  localparam logic [ST_COUNT_W-1:0] ST_DELAY_MARGIN_RESET = 13'd32;
  localparam logic [ST_COUNT_W-1:0] ST_DELAY_LOW_RESET = 13'd256;
  localparam logic [ST_COUNT_W-1:0] ST_DELAY_HIGH_RESET = 13'd1016;
  localparam logic [ST_LOG2K_W-1:0] ST_STAGE_LOG2K_RESET = 4'd10;
  localparam logic [ST_COUNT_W-1:0] ST_STAGE_FLOOR_RESET = 13'd1;
  // STAGE_FIRST reset value is min(N_STAGES-1, 38 + N_STAGES/8): the first
  // stage whose screen-reliable flips a healthy chip shows in 1,024 pairs.
  localparam int unsigned ST_STAGE_FIRST_BASE = 38;
  localparam int unsigned ST_STAGE_FIRST_DIV = 8;

  // Count values before the first evaluation.
  localparam logic [ST_LAT_W-1:0] ST_LAT_NONE_MIN = 5'h1F;
  localparam logic [ST_BYTE_W-1:0] ST_STAGE_NONE = 8'hFF;

endpackage
