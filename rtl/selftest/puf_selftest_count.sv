// puf_selftest counting pipeline: registers each taken result, updates the
// counts of its test, writes the STAGE test's per-stage words to the result
// RAM and registers each test's verdict (specification section 7).
module puf_selftest_count
  import puf_pkg::*;
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    seq_cnt_start_i,
    input  logic                                    seq_cnt_take_i,
    input  st_eval_tag_t                            seq_cnt_tag_i,
    input  logic             [        ST_LAT_W-1:0] seq_cnt_latency_i,
    input  puf_eval_result_t                        eval_cnt_result_i,
    // The enables, the seed and the K fields are the sequencer's.
    /* verilator lint_off UNUSEDSIGNAL */
    input  st_cfg_t                                 csr_all_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output st_tests_t                               cnt_seq_cause_o,
    output st_counts_t                              cnt_csr_counts_o,
    output logic                                    cnt_ram_wr_en_o,
    output logic             [$clog2(N_STAGES)-1:0] cnt_ram_wr_addr_o,
    output logic             [       ST_WORD_W-1:0] cnt_ram_wr_data_o
);

  localparam int unsigned IDX_W = $clog2(N_STAGES);
  localparam logic [ST_COUNT_W-1:0] COUNT_ONE = ST_COUNT_W'(1);

  // Stage 1 (edge V+1): the taken result, registered.
  logic                              cnt_valid_q;
  puf_eval_result_t                  cnt_result_q;
  st_eval_tag_t                      cnt_tag_q;
  logic             [  ST_LAT_W-1:0] cnt_lat_q;

  logic                              cnt_rel;
  logic                              cnt_bad;
  logic                              cnt_is_timing;
  logic                              cnt_is_bias;
  logic                              cnt_is_cons;
  logic                              cnt_is_delay;
  logic                              cnt_is_stage;

  // Stage 2 (edge V+2): the counts.
  st_counts_t                        cnt_counts_q;
  st_counts_t                        cnt_counts_d;
  logic                              cnt_first_r1_q;
  logic                              cnt_first_rel_q;
  logic             [ST_COUNT_W-1:0] cnt_pairs_q;
  logic             [ST_COUNT_W-1:0] cnt_pairs_d;
  logic             [ST_COUNT_W-1:0] cnt_flips_q;
  logic             [ST_COUNT_W-1:0] cnt_flips_d;
  logic                              cnt_pair_both;
  logic                              cnt_pair_flip;
  logic                              cnt_stage_end;
  logic                              cnt_stage_fail;
  logic                              cnt_verdict_q;
  st_test_e                          cnt_verdict_test_q;

  st_result_word_t                   cnt_word;

  // Stage 3 (edge V+3): the verdict.
  st_tests_t                         cnt_cause_q;
  st_tests_t                         cnt_cause_d;
  logic             [  ST_SUM_W-1:0] cnt_unrel_floor;
  logic                              cnt_fail_timing;
  logic                              cnt_fail_bias;
  logic                              cnt_fail_cons;
  logic                              cnt_fail_delay;
  logic                              cnt_fail_stage;

  // Results are held only in the cycle after they are taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_valid_q  <= 1'b0;
      cnt_result_q <= '0;
      cnt_tag_q    <= '0;
      cnt_lat_q    <= '0;
    end else begin
      cnt_valid_q  <= seq_cnt_take_i && !seq_cnt_start_i;
      cnt_result_q <= seq_cnt_take_i ? eval_cnt_result_i : '0;
      cnt_tag_q    <= seq_cnt_take_i ? seq_cnt_tag_i : '0;
      cnt_lat_q    <= seq_cnt_take_i ? seq_cnt_latency_i : '0;
    end
  end

  // Screen flag and the four triples that the ordered thresholds exclude.
  assign cnt_rel = (cnt_result_q.r1 == cnt_result_q.r2) && (cnt_result_q.r2 == cnt_result_q.r3);
  assign cnt_bad = (cnt_result_q.r1 && !cnt_result_q.r2) || (cnt_result_q.r3 && !cnt_result_q.r1);

  assign cnt_is_timing = cnt_valid_q && (cnt_tag_q.test == ST_TEST_TIMING);
  assign cnt_is_bias = cnt_valid_q && (cnt_tag_q.test == ST_TEST_BIAS);
  assign cnt_is_cons = cnt_valid_q && (cnt_tag_q.test == ST_TEST_CONS);
  assign cnt_is_delay = cnt_valid_q && (cnt_tag_q.test == ST_TEST_DELAY);
  assign cnt_is_stage = cnt_valid_q && (cnt_tag_q.test == ST_TEST_STAGE);

  // A pair counts when both of its results are screen-reliable, and flips
  // when their r1 differ.
  assign cnt_pair_both = cnt_first_rel_q && cnt_rel;
  assign cnt_pair_flip = cnt_pair_both && (cnt_first_r1_q != cnt_result_q.r1);
  assign cnt_pairs_d = cnt_pairs_q + (cnt_pair_both ? COUNT_ONE : '0);
  assign cnt_flips_d = cnt_flips_q + (cnt_pair_flip ? COUNT_ONE : '0);
  assign cnt_stage_end = cnt_is_stage && cnt_tag_q.second && cnt_tag_q.last_stage;
  assign cnt_stage_fail = (cnt_tag_q.stage >= csr_all_cfg_i.stage_first) &&
      (cnt_flips_d < csr_all_cfg_i.stage_floor);

  always_comb begin
    cnt_counts_d = cnt_counts_q;
    if (cnt_is_timing) begin
      if (cnt_lat_q < cnt_counts_q.lat_min_seen) cnt_counts_d.lat_min_seen = cnt_lat_q;
      if (cnt_lat_q > cnt_counts_q.lat_max_seen) cnt_counts_d.lat_max_seen = cnt_lat_q;
    end
    if (cnt_is_bias && cnt_result_q.r1) cnt_counts_d.ones = cnt_counts_q.ones + COUNT_ONE;
    if (cnt_is_cons && cnt_bad) cnt_counts_d.bad = cnt_counts_q.bad + COUNT_ONE;
    if (cnt_is_delay && !cnt_rel) begin
      if (cnt_tag_q.dsel) begin
        cnt_counts_d.unrel1 = cnt_counts_q.unrel1 + COUNT_ONE;
      end else begin
        cnt_counts_d.unrel0 = cnt_counts_q.unrel0 + COUNT_ONE;
      end
    end
    if (cnt_stage_end && cnt_stage_fail) begin
      cnt_counts_d.stage_failed = cnt_counts_q.stage_failed + ST_BYTE_W'(1);
      if (cnt_counts_q.stage_first_failed == ST_STAGE_NONE) begin
        cnt_counts_d.stage_first_failed = ST_BYTE_W'(cnt_tag_q.stage);
      end
    end
    if (seq_cnt_start_i) begin
      cnt_counts_d = '0;
      cnt_counts_d.lat_min_seen = ST_LAT_NONE_MIN;
      cnt_counts_d.stage_first_failed = ST_STAGE_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_counts_q <= '0;
    end else if (cnt_valid_q || seq_cnt_start_i) begin
      cnt_counts_q <= cnt_counts_d;
    end
  end

  // The first result of a pair waits for the second, then clears.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_first_r1_q  <= 1'b0;
      cnt_first_rel_q <= 1'b0;
    end else if (seq_cnt_start_i) begin
      cnt_first_r1_q  <= 1'b0;
      cnt_first_rel_q <= 1'b0;
    end else if (cnt_is_stage) begin
      cnt_first_r1_q  <= cnt_tag_q.second ? 1'b0 : cnt_result_q.r1;
      cnt_first_rel_q <= cnt_tag_q.second ? 1'b0 : cnt_rel;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_pairs_q <= '0;
      cnt_flips_q <= '0;
    end else if (seq_cnt_start_i || cnt_stage_end) begin
      cnt_pairs_q <= '0;
      cnt_flips_q <= '0;
    end else if (cnt_is_stage && cnt_tag_q.second) begin
      cnt_pairs_q <= cnt_pairs_d;
      cnt_flips_q <= cnt_flips_d;
    end
  end

  // One RESULT word per stage, with the stage's last pair included.
  always_comb begin
    cnt_word          = '0;
    cnt_word.pairs    = cnt_pairs_d;
    cnt_word.flips    = cnt_flips_d;
    cnt_ram_wr_en_o   = cnt_stage_end;
    cnt_ram_wr_addr_o = IDX_W'(cnt_tag_q.stage);
    cnt_ram_wr_data_o = cnt_word;
  end

  // The verdict reads the counts a cycle after their last update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_verdict_q      <= 1'b0;
      cnt_verdict_test_q <= ST_TEST_NONE;
    end else begin
      cnt_verdict_q      <= cnt_valid_q && cnt_tag_q.last_test && !seq_cnt_start_i;
      cnt_verdict_test_q <= cnt_valid_q ? cnt_tag_q.test : ST_TEST_NONE;
    end
  end

  assign cnt_unrel_floor = ST_SUM_W'(cnt_counts_q.unrel0) + ST_SUM_W'(csr_all_cfg_i.delay_margin);
  assign cnt_fail_timing = (cnt_counts_q.lat_min_seen < csr_all_cfg_i.lat_min) ||
      (cnt_counts_q.lat_max_seen > csr_all_cfg_i.lat_max);
  assign cnt_fail_bias = (cnt_counts_q.ones < csr_all_cfg_i.bias_low) ||
      (cnt_counts_q.ones > csr_all_cfg_i.bias_high);
  assign cnt_fail_cons = (cnt_counts_q.bad > csr_all_cfg_i.cons_max);
  assign cnt_fail_delay = (cnt_counts_q.unrel0 < csr_all_cfg_i.delay_low) ||
      (cnt_counts_q.unrel0 > csr_all_cfg_i.delay_high) ||
      (cnt_counts_q.unrel1 < csr_all_cfg_i.delay_low) ||
      (cnt_counts_q.unrel1 > csr_all_cfg_i.delay_high) ||
      (ST_SUM_W'(cnt_counts_q.unrel1) < cnt_unrel_floor);
  assign cnt_fail_stage = (cnt_counts_q.stage_failed != '0);

  always_comb begin
    cnt_cause_d = cnt_cause_q;
    if (cnt_verdict_q) begin
      unique case (cnt_verdict_test_q)
        ST_TEST_TIMING: cnt_cause_d.timing = cnt_fail_timing;
        ST_TEST_BIAS:   cnt_cause_d.bias = cnt_fail_bias;
        ST_TEST_CONS:   cnt_cause_d.cons = cnt_fail_cons;
        ST_TEST_DELAY:  cnt_cause_d.delay = cnt_fail_delay;
        ST_TEST_STAGE:  cnt_cause_d.stage = cnt_fail_stage;
        default:        cnt_cause_d = cnt_cause_q;
      endcase
    end
    if (seq_cnt_start_i) cnt_cause_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_cause_q <= '0;
    end else begin
      cnt_cause_q <= cnt_cause_d;
    end
  end

  assign cnt_seq_cause_o  = cnt_cause_q;
  assign cnt_csr_counts_o = cnt_counts_q;

endmodule
