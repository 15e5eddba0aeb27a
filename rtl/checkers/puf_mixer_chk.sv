// Bound checker of puf_mixer: fb, collector and challenge updates as in
// specification section 16 (init, commit, next, clear, zeroize) and a
// challenge output that changes only when told to. Simulation and formal only.
module puf_mixer_chk
  import puf_pkg::*;
#(
    parameter int unsigned N_STAGES = 64,
    localparam int unsigned IDX_W = $clog2(N_STAGES)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic          [N_STAGES-1:0] lfsr_mix_state_i,
    input logic          [N_STAGES-1:0] lfsr_mix_state_next_i,
    input logic                         stage_mix_init_i,
    input logic                         stage_mix_commit_i,
    input logic                         stage_mix_commit_init_i,
    input logic          [   IDX_W-1:0] stage_mix_commit_index_i,
    input puf_decision_t                stage_mix_decision_i,
    input logic                         stage_mix_next_i,
    input logic                         stage_mix_next_stage2_i,
    input logic                         seq_mix_clear_i,
    input logic                         seq_all_zeroize_i,
    input logic          [N_STAGES-1:0] mix_puf_challenge_o,
    input logic                         mix_fb_q,
    input logic          [N_STAGES-1:0] mix_collector_q
);

  localparam int unsigned FB_LOW = N_STAGES / 4 - 1;
  localparam int unsigned FB_MID = N_STAGES / 2 - 1;
  localparam int unsigned FB_HIGH = 3 * N_STAGES / 4 - 1;

  logic                chk_fb_after;
  logic [N_STAGES-1:0] chk_collector_after;
  logic [N_STAGES-1:0] chk_fb_vector;
  logic                chk_restart;
  logic                chk_collect;

  assign chk_restart = seq_all_zeroize_i | seq_mix_clear_i | stage_mix_init_i;
  assign chk_collect = stage_mix_commit_i & ~stage_mix_commit_init_i;

  // fb and collector including this edge's commit.
  always_comb begin
    chk_fb_after = mix_fb_q;
    if (stage_mix_commit_i && stage_mix_decision_i.reliable) begin
      chk_fb_after = stage_mix_decision_i.value;
    end
    chk_collector_after = mix_collector_q;
    if (chk_collect && 32'(stage_mix_commit_index_i) < N_STAGES) begin
      chk_collector_after[stage_mix_commit_index_i] = stage_mix_decision_i.reliable ?
                                                      stage_mix_decision_i.value : 1'b0;
    end
    chk_fb_vector = '0;
    chk_fb_vector[FB_LOW] = chk_fb_after;
    chk_fb_vector[FB_MID] = chk_fb_after;
    chk_fb_vector[FB_HIGH] = chk_fb_after;
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {mix_puf_challenge_o, mix_fb_q, mix_collector_q}
  ));

  a_challenge_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stage_mix_init_i && !stage_mix_next_i && !seq_all_zeroize_i |=> $stable(
      mix_puf_challenge_o
  ));

  a_zeroize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_zeroize_i |=> mix_puf_challenge_o == '0 && !mix_fb_q && mix_collector_q == '0);
  a_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_restart |=> !mix_fb_q && mix_collector_q == '0);
  a_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_mix_init_i && !seq_all_zeroize_i |=> mix_puf_challenge_o == $past(
      lfsr_mix_state_i
  ));
  a_next_stage1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_mix_next_i && !stage_mix_next_stage2_i && !stage_mix_init_i && !seq_all_zeroize_i
    |=> mix_puf_challenge_o == $past(
      lfsr_mix_state_next_i ^ chk_fb_vector
  ));
  a_next_stage2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_mix_next_i && stage_mix_next_stage2_i && !stage_mix_init_i && !seq_all_zeroize_i
    |=> mix_puf_challenge_o == $past(
      lfsr_mix_state_next_i ^ chk_collector_after
  ));
  a_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_restart |=> mix_fb_q == $past(
      chk_fb_after
  ) && mix_collector_q == $past(
      chk_collector_after
  ));

endmodule
