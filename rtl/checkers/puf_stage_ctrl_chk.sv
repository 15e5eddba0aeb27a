// Bound checker of puf_stage_ctrl: the op and evaluation handshakes, the room
// rule for stage-2 bits and the number of decisions per op (specification
// sections 5, 7.4 and 8). Simulation and formal only.
module puf_stage_ctrl_chk
  import puf_pkg::*;
#(
    parameter int unsigned N_STAGES = 64,
    localparam int unsigned IDX_W = $clog2(N_STAGES)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      seq_stage_op_valid_i,
    input puf_stage_op_t             seq_stage_op_i,
    input logic                      stage_seq_op_ready_o,
    input logic                      stage_seq_idle_o,
    input logic                      stage_seq_error_o,
    input puf_err_e                  stage_seq_err_code_o,
    input logic                      seq_all_zeroize_i,
    input logic                      stage_eval_req_valid_o,
    input logic                      eval_stage_req_ready_i,
    input logic                      eval_stage_result_valid_i,
    input logic                      eval_stage_error_i,
    input puf_err_e                  eval_stage_err_code_i,
    input logic                      stage_tlri_stage2_o,
    input logic                      tlri_stage_decision_valid_i,
    input puf_decision_t             tlri_stage_decision_i,
    input logic                      stage_lfsr_shift_o,
    input logic                      stage_mix_init_o,
    input logic                      stage_mix_commit_o,
    input logic                      stage_mix_commit_init_o,
    input logic          [IDX_W-1:0] stage_mix_commit_index_o,
    input puf_decision_t             stage_mix_decision_o,
    input logic                      stage_mix_next_o,
    input logic                      stage_mix_next_stage2_o,
    input logic                      stage_asm_bit_valid_o,
    input logic                      stage_asm_bit_o,
    input logic                      asm_stage_room_i,
    input logic                      asm_stage_overflow_i,
    input logic                      stage_csr_reliable_o
);

  localparam logic [STAGE2_CNT_W:0] STAGE1_DECISIONS = (STAGE2_CNT_W + 1)'(N_STAGES + 1);

  logic                  chk_op_xfer;
  logic                  chk_req_xfer;
  logic                  chk_decide;
  logic                  chk_vote;
  logic                  chk_stop;
  logic                  chk_outstanding_q;  // a request transferred, no result or error yet
  logic                  chk_req_allowed_q;  // a challenge was registered, not yet requested
  logic                  chk_first_q;  // the next request is a bit's first evaluation
  logic                  chk_room_seen_q;  // room was high at the bit's first launch
  logic [STAGE2_CNT_W:0] chk_left_q;  // decisions the current op still owes

  assign chk_op_xfer = seq_stage_op_valid_i & stage_seq_op_ready_o & ~seq_all_zeroize_i;
  assign chk_req_xfer = stage_eval_req_valid_o & eval_stage_req_ready_i;
  assign chk_decide = stage_mix_commit_o | stage_asm_bit_valid_o;
  assign chk_vote = chk_outstanding_q & eval_stage_result_valid_i & ~tlri_stage_decision_valid_i &
                    ~seq_all_zeroize_i;
  assign chk_stop = seq_all_zeroize_i | stage_seq_error_o;

  // Reference bookkeeping, kept apart from the unit's own state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_outstanding_q <= 1'b0;
      chk_req_allowed_q <= 1'b0;
      chk_first_q       <= 1'b0;
      chk_room_seen_q   <= 1'b0;
      chk_left_q        <= '0;
    end else begin
      if (chk_stop || eval_stage_result_valid_i || eval_stage_error_i) begin
        chk_outstanding_q <= 1'b0;
      end else if (chk_req_xfer) begin
        chk_outstanding_q <= 1'b1;
      end

      if (chk_stop || chk_req_xfer) begin
        chk_req_allowed_q <= 1'b0;
      end else if (stage_mix_init_o || stage_mix_next_o || chk_vote) begin
        chk_req_allowed_q <= 1'b1;
      end

      if (chk_stop || chk_req_xfer) begin
        chk_first_q <= 1'b0;
      end else if (chk_op_xfer || stage_mix_next_o) begin
        chk_first_q <= 1'b1;
      end

      if (chk_stop || stage_asm_bit_valid_o) begin
        chk_room_seen_q <= 1'b0;
      end else if (chk_req_xfer && chk_first_q) begin
        chk_room_seen_q <= asm_stage_room_i;
      end

      if (chk_stop) begin
        chk_left_q <= '0;
      end else if (chk_op_xfer) begin
        chk_left_q <= seq_stage_op_i.stage2 ? {1'b0, seq_stage_op_i.count} : STAGE1_DECISIONS;
      end else if (chk_decide) begin
        chk_left_q <= chk_left_q - 1'b1;
      end
    end
  end

  // Op handshake: the sequencer holds an offered op, unchanged, until it is
  // taken; it may withdraw it only in the cycle that ends the run (an error
  // or abort), which the zeroize strobe follows. stage_ctrl is ready while
  // idle and in the last decision cycle.
  a_op_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_stage_op_valid_i && !stage_seq_op_ready_o && !chk_stop ##1 seq_stage_op_valid_i
    |-> $stable(
      seq_stage_op_i
  ));
  a_op_valid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_stage_op_valid_i && !stage_seq_op_ready_o && !chk_stop ##1
    !seq_stage_op_valid_i && !chk_stop |=> seq_all_zeroize_i);
  a_op_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_seq_idle_o |-> stage_seq_op_ready_o);
  a_op_ready_when :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_seq_op_ready_o |-> stage_seq_idle_o ||
                             (chk_decide && chk_left_q == (STAGE2_CNT_W + 1)'(1)));
  a_op_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_op_xfer |=> !stage_seq_idle_o);
  a_op_xfer_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_op_xfer |-> (seq_stage_op_i.stage2 ?
                     (stage_lfsr_shift_o && stage_mix_next_o && stage_mix_next_stage2_o &&
                      !stage_mix_init_o) :
                     (stage_mix_init_o && !stage_mix_next_o)));

  // Evaluation handshake: a request follows a registered challenge (or a
  // vote) in the next cycle, is held until taken except while a stage-2 bit
  // waits for room, and only one is outstanding at a time.
  a_req_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_eval_req_valid_o |-> chk_req_allowed_q);
  a_req_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_mix_init_o || stage_mix_next_o || chk_vote) && !chk_stop
    |=> stage_eval_req_valid_o || seq_all_zeroize_i ||
        (stage_tlri_stage2_o && chk_first_q && !asm_stage_room_i));
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_eval_req_valid_o && !eval_stage_req_ready_i && !chk_stop
    |=> stage_eval_req_valid_o || seq_all_zeroize_i || !asm_stage_room_i);
  a_req_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(chk_outstanding_q && stage_eval_req_valid_o));
  a_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eval_stage_result_valid_i || eval_stage_error_i |-> chk_outstanding_q);
  a_idle_not_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_seq_idle_o && chk_outstanding_q));
  a_idle_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_seq_idle_o |-> !stage_eval_req_valid_o && !chk_decide);

  // Room: a stage-2 bit reaches resp_asm only if room was high when its first
  // evaluation launched; overflow is reported only while waiting for room.
  a_bit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_asm_bit_valid_o |-> chk_room_seen_q);
  a_first_launch_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_req_xfer && chk_first_q && stage_tlri_stage2_o |-> asm_stage_room_i);
  a_overflow_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_seq_error_o && stage_seq_err_code_o == ERR_RESP_OVERFLOW
    |-> !asm_stage_room_i && asm_stage_overflow_i && stage_tlri_stage2_o && chk_first_q);

  // Decisions: each op makes exactly its number of decisions, each in a cycle
  // with a result and a decision from tlri, none after the op ended.
  a_decide_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_decide |-> chk_left_q != '0);
  a_decide_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_decide |-> eval_stage_result_valid_i && tlri_stage_decision_valid_i && chk_outstanding_q);
  a_decide_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_outstanding_q && eval_stage_result_valid_i && tlri_stage_decision_valid_i && !chk_stop
    |-> chk_decide);
  a_op_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_op_xfer |-> chk_left_q == '0 || (chk_decide && chk_left_q == (STAGE2_CNT_W + 1)'(1)));
  a_idle_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_seq_idle_o |-> chk_left_q == '0);
  a_stage2_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(stage_mix_commit_o && stage_asm_bit_valid_o));
  a_commit_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_mix_commit_o && !stage_mix_commit_init_o |-> 32'(stage_mix_commit_index_o) < N_STAGES);
  a_commit_init_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_mix_commit_o |-> stage_mix_commit_init_o == (chk_left_q == STAGE1_DECISIONS));
  a_decision_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_decide |-> stage_mix_decision_o == tlri_stage_decision_i &&
                   stage_asm_bit_o == tlri_stage_decision_i.value);
  a_reliable_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_csr_reliable_o == (stage_mix_commit_o && !stage_mix_commit_init_o &&
                             tlri_stage_decision_i.reliable));
  a_shift_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_lfsr_shift_o == stage_mix_next_o);
  a_next_after_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_decide && chk_left_q > (STAGE2_CNT_W + 1)'(1) |-> stage_mix_next_o);
  a_no_next_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_mix_next_o && !chk_op_xfer |-> chk_decide && chk_left_q > (STAGE2_CNT_W + 1)'(1));
  a_init_next_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_mix_init_o && stage_mix_next_o));

  // Errors: an evaluation error is passed on with its code at once, and the
  // unit is idle in the next cycle; zeroize leaves nothing running.
  a_eval_error_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eval_stage_error_i && chk_outstanding_q && !seq_all_zeroize_i
    |-> stage_seq_error_o && stage_seq_err_code_o == eval_stage_err_code_i);
  a_error_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_seq_error_o |-> stage_seq_err_code_o != ERR_NONE);
  a_error_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_seq_error_o |=> stage_seq_idle_o && !stage_seq_error_o);
  a_zeroize_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_all_zeroize_i |=> stage_seq_idle_o);
  a_zeroize_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_zeroize_i |-> !(stage_eval_req_valid_o || stage_lfsr_shift_o || stage_mix_init_o ||
                            stage_mix_commit_o || stage_asm_bit_valid_o || stage_csr_reliable_o ||
                            stage_seq_error_o));

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        stage_seq_op_ready_o,
        stage_seq_idle_o,
        stage_seq_error_o,
        stage_eval_req_valid_o,
        stage_lfsr_shift_o,
        stage_mix_init_o,
        stage_mix_commit_o,
        stage_mix_next_o,
        stage_asm_bit_valid_o,
        stage_csr_reliable_o
      }
  ));

endmodule
