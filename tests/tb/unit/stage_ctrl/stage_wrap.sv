// Stage datapath cluster for the stage_ctrl bench: puf_stage_ctrl, puf_lfsr,
// puf_mixer and puf_tlri wired as in sojourn_puf; the sequencer, eval_ctrl
// and resp_asm sides are ports, and the internal strobes are brought out.
`timescale 1ns / 1ps
module stage_wrap
  import puf_pkg::*;
#(
    parameter int unsigned N_STAGES  = 64,
    parameter int unsigned MAX_VOTES = 7,
    parameter int unsigned IDX_W     = $clog2(N_STAGES)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // sequencer side
    input  logic                            seq_stage_op_valid_i,
    input  puf_stage_op_t                   seq_stage_op_i,
    output logic                            stage_seq_op_ready_o,
    output logic                            stage_seq_idle_o,
    output logic                            stage_seq_error_o,
    output puf_err_e                        stage_seq_err_code_o,
    input  logic                            seq_all_zeroize_i,
    input  logic                            seq_lfsr_poly_load_i,
    input  logic             [N_STAGES-1:0] csr_lfsr_poly_i,
    input  logic                            seq_lfsr_seed_load_i,
    input  logic             [N_STAGES-1:0] csr_lfsr_seed_i,
    input  logic                            seq_mix_clear_i,
    input  puf_vote_cfg_t                   seq_tlri_cfg_i,
    output logic                            lfsr_seq_poly_in_zero_o,
    output logic                            lfsr_seq_seed_in_zero_o,
    output logic                            lfsr_seq_taps_zero_o,
    output logic                            lfsr_seq_state_zero_o,
    // eval_ctrl side
    output logic                            stage_eval_req_valid_o,
    input  logic                            eval_stage_req_ready_i,
    input  logic                            eval_stage_result_valid_i,
    input  puf_eval_result_t                eval_stage_result_i,
    input  logic                            eval_stage_error_i,
    input  puf_err_e                        eval_stage_err_code_i,
    output logic             [N_STAGES-1:0] mix_puf_challenge_o,
    // resp_asm and csr side
    output logic                            stage_asm_bit_valid_o,
    output logic                            stage_asm_bit_o,
    input  logic                            asm_stage_room_i,
    input  logic                            asm_stage_overflow_i,
    output logic                            stage_csr_reliable_o,
    // internal strobes, observed by the bench
    output logic                            stage_tlri_stage2_o,
    output logic                            tlri_stage_decision_valid_o,
    output puf_decision_t                   tlri_stage_decision_o,
    output logic                            stage_lfsr_shift_o,
    output logic                            stage_mix_init_o,
    output logic                            stage_mix_commit_o,
    output logic                            stage_mix_commit_init_o,
    output logic             [   IDX_W-1:0] stage_mix_commit_index_o,
    output puf_decision_t                   stage_mix_decision_o,
    output logic                            stage_mix_next_o,
    output logic                            stage_mix_next_stage2_o,
    output logic             [N_STAGES-1:0] lfsr_mix_state_o,
    output logic             [N_STAGES-1:0] lfsr_mix_state_next_o
);

  puf_stage_ctrl #(
      .N_STAGES(N_STAGES)
  ) u_stage_ctrl (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .seq_stage_op_valid_i       (seq_stage_op_valid_i),
      .seq_stage_op_i             (seq_stage_op_i),
      .stage_seq_op_ready_o       (stage_seq_op_ready_o),
      .stage_seq_idle_o           (stage_seq_idle_o),
      .stage_seq_error_o          (stage_seq_error_o),
      .stage_seq_err_code_o       (stage_seq_err_code_o),
      .seq_all_zeroize_i          (seq_all_zeroize_i),
      .stage_eval_req_valid_o     (stage_eval_req_valid_o),
      .eval_stage_req_ready_i     (eval_stage_req_ready_i),
      .eval_stage_result_valid_i  (eval_stage_result_valid_i),
      .eval_stage_error_i         (eval_stage_error_i),
      .eval_stage_err_code_i      (eval_stage_err_code_i),
      .stage_tlri_stage2_o        (stage_tlri_stage2_o),
      .tlri_stage_decision_valid_i(tlri_stage_decision_valid_o),
      .tlri_stage_decision_i      (tlri_stage_decision_o),
      .stage_lfsr_shift_o         (stage_lfsr_shift_o),
      .stage_mix_init_o           (stage_mix_init_o),
      .stage_mix_commit_o         (stage_mix_commit_o),
      .stage_mix_commit_init_o    (stage_mix_commit_init_o),
      .stage_mix_commit_index_o   (stage_mix_commit_index_o),
      .stage_mix_decision_o       (stage_mix_decision_o),
      .stage_mix_next_o           (stage_mix_next_o),
      .stage_mix_next_stage2_o    (stage_mix_next_stage2_o),
      .stage_asm_bit_valid_o      (stage_asm_bit_valid_o),
      .stage_asm_bit_o            (stage_asm_bit_o),
      .asm_stage_room_i           (asm_stage_room_i),
      .asm_stage_overflow_i       (asm_stage_overflow_i),
      .stage_csr_reliable_o       (stage_csr_reliable_o)
  );

  puf_lfsr #(
      .N_STAGES(N_STAGES)
  ) u_lfsr (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .seq_lfsr_poly_load_i   (seq_lfsr_poly_load_i),
      .csr_lfsr_poly_i        (csr_lfsr_poly_i),
      .seq_lfsr_seed_load_i   (seq_lfsr_seed_load_i),
      .csr_lfsr_seed_i        (csr_lfsr_seed_i),
      .stage_lfsr_shift_i     (stage_lfsr_shift_o),
      .seq_all_zeroize_i      (seq_all_zeroize_i),
      .lfsr_mix_state_o       (lfsr_mix_state_o),
      .lfsr_mix_state_next_o  (lfsr_mix_state_next_o),
      .lfsr_seq_poly_in_zero_o(lfsr_seq_poly_in_zero_o),
      .lfsr_seq_seed_in_zero_o(lfsr_seq_seed_in_zero_o),
      .lfsr_seq_taps_zero_o   (lfsr_seq_taps_zero_o),
      .lfsr_seq_state_zero_o  (lfsr_seq_state_zero_o)
  );

  puf_mixer #(
      .N_STAGES(N_STAGES)
  ) u_mixer (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .lfsr_mix_state_i        (lfsr_mix_state_o),
      .lfsr_mix_state_next_i   (lfsr_mix_state_next_o),
      .stage_mix_init_i        (stage_mix_init_o),
      .stage_mix_commit_i      (stage_mix_commit_o),
      .stage_mix_commit_init_i (stage_mix_commit_init_o),
      .stage_mix_commit_index_i(stage_mix_commit_index_o),
      .stage_mix_decision_i    (stage_mix_decision_o),
      .stage_mix_next_i        (stage_mix_next_o),
      .stage_mix_next_stage2_i (stage_mix_next_stage2_o),
      .seq_mix_clear_i         (seq_mix_clear_i),
      .seq_all_zeroize_i       (seq_all_zeroize_i),
      .mix_puf_challenge_o     (mix_puf_challenge_o)
  );

  puf_tlri #(
      .MAX_VOTES(MAX_VOTES)
  ) u_tlri (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .seq_tlri_cfg_i             (seq_tlri_cfg_i),
      .stage_tlri_stage2_i        (stage_tlri_stage2_o),
      .eval_tlri_result_valid_i   (eval_stage_result_valid_i),
      .eval_tlri_result_i         (eval_stage_result_i),
      .seq_all_zeroize_i          (seq_all_zeroize_i),
      .tlri_stage_decision_valid_o(tlri_stage_decision_valid_o),
      .tlri_stage_decision_o      (tlri_stage_decision_o)
  );

endmodule
