// Challenge formation: the feedback bit fb, the stage-1 collector and the
// challenge output register that drives the macro's mux stages
// (specification sections 5.1 and 16).
module puf_mixer
  import puf_pkg::*;
#(
    parameter int unsigned N_STAGES = 64,
    localparam int unsigned IDX_W = $clog2(N_STAGES)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic          [N_STAGES-1:0] lfsr_mix_state_i,
    input  logic          [N_STAGES-1:0] lfsr_mix_state_next_i,
    input  logic                         stage_mix_init_i,
    input  logic                         stage_mix_commit_i,
    input  logic                         stage_mix_commit_init_i,
    input  logic          [   IDX_W-1:0] stage_mix_commit_index_i,
    input  puf_decision_t                stage_mix_decision_i,
    input  logic                         stage_mix_next_i,
    input  logic                         stage_mix_next_stage2_i,
    input  logic                         seq_mix_clear_i,
    input  logic                         seq_all_zeroize_i,
    output logic          [N_STAGES-1:0] mix_puf_challenge_o
);

  if (N_STAGES < 32 || N_STAGES > 128 || (N_STAGES % 4) != 0) begin : gen_bad_n_stages
    $error("N_STAGES must be a multiple of 4 from 32 to 128");
  end

  // Feedback enters the 1-based stages n/4, n/2 and 3n/4.
  localparam logic [N_STAGES-1:0] FB_MASK = (N_STAGES'(1) << (N_STAGES / 4 - 1))
                                          | (N_STAGES'(1) << (N_STAGES / 2 - 1))
                                          | (N_STAGES'(1) << (3 * N_STAGES / 4 - 1));

  logic                mix_fb_q;
  logic                mix_fb_d;
  logic                mix_fb_en;
  logic                mix_fb_commit;
  logic                mix_fb_next;
  logic [N_STAGES-1:0] mix_collector_q;
  logic [N_STAGES-1:0] mix_collector_d;
  logic                mix_collector_en;
  logic                mix_collector_commit;
  logic [N_STAGES-1:0] mix_collector_next;
  logic [N_STAGES-1:0] mix_challenge_q;
  logic [N_STAGES-1:0] mix_challenge_d;
  logic                mix_challenge_en;
  logic                mix_restart;

  // Init, clear and zeroize all start fb and the collector from zero; init
  // overrides a commit in the same edge.
  assign mix_restart = seq_all_zeroize_i | seq_mix_clear_i | stage_mix_init_i;

  // Values after this edge's commit: the next challenge is formed from them in
  // the same cycle, so a decision reaches the challenge register at once.
  assign mix_fb_commit = stage_mix_commit_i & stage_mix_decision_i.reliable;
  assign mix_fb_next = mix_fb_commit ? stage_mix_decision_i.value : mix_fb_q;

  assign mix_collector_commit = stage_mix_commit_i & ~stage_mix_commit_init_i;
  always_comb begin
    mix_collector_next = mix_collector_q;
    for (int i = 0; i < N_STAGES; i++) begin
      if (mix_collector_commit && stage_mix_commit_index_i == IDX_W'(i)) begin
        // An unreliable decision collects 0.
        mix_collector_next[i] = stage_mix_decision_i.reliable & stage_mix_decision_i.value;
      end
    end
  end

  assign mix_fb_en = mix_restart | mix_fb_commit;
  assign mix_fb_d = mix_restart ? 1'b0 : mix_fb_next;

  assign mix_collector_en = mix_restart | mix_collector_commit;
  assign mix_collector_d = mix_restart ? '0 : mix_collector_next;

  assign mix_challenge_en = seq_all_zeroize_i | stage_mix_init_i | stage_mix_next_i;
  always_comb begin
    if (seq_all_zeroize_i) begin
      mix_challenge_d = '0;
    end else if (stage_mix_init_i) begin
      mix_challenge_d = lfsr_mix_state_i;
    end else if (stage_mix_next_stage2_i) begin
      mix_challenge_d = lfsr_mix_state_next_i ^ mix_collector_next;
    end else begin
      mix_challenge_d = lfsr_mix_state_next_i ^ (FB_MASK & {N_STAGES{mix_fb_next}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_fb_q <= 1'b0;
    end else if (mix_fb_en) begin
      mix_fb_q <= mix_fb_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_collector_q <= '0;
    end else if (mix_collector_en) begin
      mix_collector_q <= mix_collector_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_challenge_q <= '0;
    end else if (mix_challenge_en) begin
      mix_challenge_q <= mix_challenge_d;
    end
  end

  assign mix_puf_challenge_o = mix_challenge_q;

endmodule
