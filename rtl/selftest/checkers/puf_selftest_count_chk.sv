// Bound checker of puf_selftest_count: counts within K, result RAM writes
// only at the end of a stage, causes set only by a verdict, and the pair
// registers empty outside STAGE pairs (specification section 7).
// Simulation only.
module puf_selftest_count_chk
  import puf_selftest_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         seq_cnt_start_i,
    input logic         cnt_valid_q,
    // Only the fields named in the properties are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input st_eval_tag_t cnt_tag_q,
    input st_counts_t   cnt_counts_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         cnt_verdict_q,
    input st_tests_t    cnt_cause_q,
    input logic         cnt_ram_wr_en_o,
    input logic         cnt_first_rel_q
);

  localparam logic [ST_COUNT_W-1:0] K_MAX = 13'd4096;

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_counts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cnt_counts_q.ones <= K_MAX) &&
                                                          (cnt_counts_q.bad <= K_MAX) &&
                                                          (cnt_counts_q.unrel0 <= K_MAX) &&
                                                          (cnt_counts_q.unrel1 <= K_MAX))
  else $error("puf_selftest_count_chk: a count above 4,096");

  a_ram_write_stage_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_ram_wr_en_o |-> (
      cnt_valid_q && (cnt_tag_q.test == ST_TEST_STAGE) && cnt_tag_q.second && cnt_tag_q.last_stage))
  else $error("puf_selftest_count_chk: result RAM written outside a stage end");

  a_cause_by_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cnt_cause_q != $past(
      cnt_cause_q
  )) |-> ($past(
      cnt_verdict_q
  ) || $past(
      seq_cnt_start_i
  )))
  else $error("puf_selftest_count_chk: cause changed without a verdict");

  a_pair_register_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnt_valid_q && (cnt_tag_q.test != ST_TEST_STAGE) |-> !cnt_first_rel_q)
  else $error("puf_selftest_count_chk: pair register held outside STAGE");

  /* verilator lint_on SYNCASYNCNET */

endmodule
