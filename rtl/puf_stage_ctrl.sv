// Stage controller: runs the STAGE1 (initialization plus N_STAGES decisions)
// and STAGE2 (m final bits) loops, requests each evaluation, and turns each
// decision into LFSR, mixer and response strobes (specification sections 5, 7.4, 8).
module puf_stage_ctrl
  import puf_pkg::*;
#(
    parameter int unsigned N_STAGES = 64,
    localparam int unsigned IDX_W = $clog2(N_STAGES)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // sequencer
    input  logic                      seq_stage_op_valid_i,
    input  puf_stage_op_t             seq_stage_op_i,
    output logic                      stage_seq_op_ready_o,
    output logic                      stage_seq_idle_o,
    output logic                      stage_seq_error_o,
    output puf_err_e                  stage_seq_err_code_o,
    input  logic                      seq_all_zeroize_i,
    // eval_ctrl
    output logic                      stage_eval_req_valid_o,
    input  logic                      eval_stage_req_ready_i,
    input  logic                      eval_stage_result_valid_i,
    input  logic                      eval_stage_error_i,
    input  puf_err_e                  eval_stage_err_code_i,
    // tlri
    output logic                      stage_tlri_stage2_o,
    input  logic                      tlri_stage_decision_valid_i,
    input  puf_decision_t             tlri_stage_decision_i,
    // lfsr and mixer
    output logic                      stage_lfsr_shift_o,
    output logic                      stage_mix_init_o,
    output logic                      stage_mix_commit_o,
    output logic                      stage_mix_commit_init_o,
    output logic          [IDX_W-1:0] stage_mix_commit_index_o,
    output puf_decision_t             stage_mix_decision_o,
    output logic                      stage_mix_next_o,
    output logic                      stage_mix_next_stage2_o,
    // resp_asm
    output logic                      stage_asm_bit_valid_o,
    output logic                      stage_asm_bit_o,
    input  logic                      asm_stage_room_i,
    input  logic                      asm_stage_overflow_i,
    // csr
    output logic                      stage_csr_reliable_o
);

  if (N_STAGES < 32 || N_STAGES > 128 || (N_STAGES % 4) != 0) begin : gen_bad_n_stages
    $error("N_STAGES must be a multiple of 4 from 32 to 128");
  end

  // After the initialization decision a STAGE1 op has N_STAGES more.
  localparam logic [STAGE2_CNT_W-1:0] STAGE1_MORE = STAGE2_CNT_W'(N_STAGES);

  typedef enum logic [1:0] {
    STAGE_IDLE = 2'd0,  // no op
    STAGE_REQ  = 2'd1,  // challenge registered: request an evaluation
    STAGE_WAIT = 2'd2   // evaluation running: wait for its result or error
  } stage_state_e;

  stage_state_e                    stage_state_q;
  stage_state_e                    stage_state_d;
  logic                            stage_state_en;
  logic                            stage_stage2_q;  // the running op is STAGE2
  logic                            stage_stage2_en;
  logic                            stage_init_q;  // next decision is the initialization
  logic                            stage_init_en;
  logic                            stage_first_q;  // next request is a bit's first evaluation
  logic                            stage_first_en;
  logic         [STAGE2_CNT_W-1:0] stage_more_q;  // decisions after the current one
  logic         [STAGE2_CNT_W-1:0] stage_more_d;
  logic                            stage_more_en;
  logic         [       IDX_W-1:0] stage_index_q;  // collector bit of the next stage-1 commit
  logic         [       IDX_W-1:0] stage_index_d;
  logic                            stage_index_en;

  logic                            stage_live;
  logic                            stage_result;
  logic                            stage_decide;
  logic                            stage_last;
  logic                            stage_decide_last;
  logic                            stage_decide_more;
  logic                            stage_vote;
  logic                            stage_op_ready;
  logic                            stage_op_xfer;
  logic                            stage_room_wait;
  logic                            stage_req_valid;
  logic                            stage_req_xfer;
  logic                            stage_eval_err;
  logic                            stage_overflow_err;

  // Zeroize drops everything: no strobe leaves the unit in that cycle.
  assign stage_live = ~seq_all_zeroize_i;

  // Decision cycle: the result of the outstanding evaluation ends the bit.
  assign stage_result = stage_live & (stage_state_q == STAGE_WAIT) & eval_stage_result_valid_i;
  assign stage_decide = stage_result & tlri_stage_decision_valid_i;
  assign stage_vote = stage_result & ~tlri_stage_decision_valid_i;
  assign stage_last = stage_more_q == '0;
  assign stage_decide_last = stage_decide & stage_last;
  assign stage_decide_more = stage_decide & ~stage_last;

  // Ready in the last decision cycle as well as idle, so that the next op's
  // first launch follows the last decision by one cycle, as inside an op.
  assign stage_op_ready = (stage_state_q == STAGE_IDLE) | stage_decide_last;
  assign stage_op_xfer = stage_live & seq_stage_op_valid_i & stage_op_ready;

  // A stage-2 bit is launched only when resp_asm can take it, so that every
  // final bit is accepted when its decision is made.
  assign stage_room_wait = (stage_state_q == STAGE_REQ) & stage_stage2_q & stage_first_q &
                           ~asm_stage_room_i;
  assign stage_req_valid = stage_live & (stage_state_q == STAGE_REQ) & ~stage_room_wait;
  assign stage_req_xfer = stage_req_valid & eval_stage_req_ready_i;

  assign stage_eval_err = stage_live & (stage_state_q == STAGE_WAIT) & eval_stage_error_i;
  assign stage_overflow_err = stage_live & stage_room_wait & asm_stage_overflow_i;

  always_comb begin
    stage_state_en = 1'b1;
    stage_state_d  = stage_state_q;
    if (!stage_live || stage_eval_err || stage_overflow_err) begin
      stage_state_d = STAGE_IDLE;
    end else if (stage_op_xfer) begin
      stage_state_d = STAGE_REQ;
    end else if (stage_decide_last) begin
      stage_state_d = STAGE_IDLE;
    end else if (stage_decide_more || stage_vote) begin
      stage_state_d = STAGE_REQ;
    end else if (stage_req_xfer) begin
      stage_state_d = STAGE_WAIT;
    end else begin
      stage_state_en = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_state_q <= STAGE_IDLE;
    end else if (stage_state_en) begin
      stage_state_q <= stage_state_d;
    end
  end

  // Op type, held for the whole op.
  assign stage_stage2_en = seq_all_zeroize_i | stage_op_xfer;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_stage2_q <= 1'b0;
    end else if (stage_stage2_en) begin
      stage_stage2_q <= stage_live & seq_stage_op_i.stage2;
    end
  end

  // Decisions still to come after the current one: N_STAGES for STAGE1 (the
  // initialization comes first), m - 1 for STAGE2.
  assign stage_more_en = seq_all_zeroize_i | stage_op_xfer | stage_decide_more;
  always_comb begin
    if (!stage_live) begin
      stage_more_d = '0;
    end else if (stage_op_xfer) begin
      stage_more_d = seq_stage_op_i.stage2 ? seq_stage_op_i.count - STAGE2_CNT_W'(1) : STAGE1_MORE;
    end else begin
      stage_more_d = stage_more_q - STAGE2_CNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_more_q <= '0;
    end else if (stage_more_en) begin
      stage_more_q <= stage_more_d;
    end
  end

  // The first decision of a STAGE1 op is the initialization.
  assign stage_init_en = seq_all_zeroize_i | stage_op_xfer | stage_decide;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_init_q <= 1'b0;
    end else if (stage_init_en) begin
      stage_init_q <= stage_op_xfer & ~seq_stage_op_i.stage2;
    end
  end

  // Stage-1 decision i (after the initialization) goes to collector bit i-1.
  assign stage_index_en = seq_all_zeroize_i | stage_op_xfer |
                          (stage_decide_more & ~stage_stage2_q & ~stage_init_q);
  assign stage_index_d = (stage_live && !stage_op_xfer) ? stage_index_q + IDX_W'(1) : '0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_index_q <= '0;
    end else if (stage_index_en) begin
      stage_index_q <= stage_index_d;
    end
  end

  // The room check applies to the first evaluation of each bit only; votes
  // of a bit whose first evaluation launched never wait.
  assign stage_first_en = seq_all_zeroize_i | stage_op_xfer | stage_decide_more | stage_req_xfer;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_first_q <= 1'b0;
    end else if (stage_first_en) begin
      stage_first_q <= stage_op_xfer | stage_decide_more;
    end
  end

  assign stage_seq_op_ready_o = stage_op_ready;
  assign stage_seq_idle_o = stage_state_q == STAGE_IDLE;
  assign stage_seq_error_o = stage_eval_err | stage_overflow_err;
  assign stage_seq_err_code_o     = stage_eval_err ? eval_stage_err_code_i :
                                    stage_overflow_err ? ERR_RESP_OVERFLOW : ERR_NONE;

  assign stage_eval_req_valid_o = stage_req_valid;
  assign stage_tlri_stage2_o = stage_stage2_q;

  // LFSR and mixer: a STAGE1 op starts with the unshifted state; a STAGE2 op
  // and every further bit of an op start with a shift.
  assign stage_lfsr_shift_o = stage_decide_more | (stage_op_xfer & seq_stage_op_i.stage2);
  assign stage_mix_next_o = stage_lfsr_shift_o;
  assign stage_mix_next_stage2_o = stage_op_xfer ? seq_stage_op_i.stage2 : stage_stage2_q;
  assign stage_mix_init_o = stage_op_xfer & ~seq_stage_op_i.stage2;
  assign stage_mix_commit_o = stage_decide & ~stage_stage2_q;
  assign stage_mix_commit_init_o = stage_init_q;
  assign stage_mix_commit_index_o = stage_index_q;
  assign stage_mix_decision_o = tlri_stage_decision_i;

  assign stage_asm_bit_valid_o = stage_decide & stage_stage2_q;
  assign stage_asm_bit_o = tlri_stage_decision_i.value;
  // RELIABLE_COUNT counts the N_STAGES stage-1 bits; the initialization
  // decision is not one of them.
  assign stage_csr_reliable_o     = stage_decide & ~stage_stage2_q & ~stage_init_q &
                                    tlri_stage_decision_i.reliable;

endmodule
