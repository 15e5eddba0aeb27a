// Macro-input multiplexer: one AND-OR level from the owner's flops to the
// macro, so the controller's evaluation timing is unchanged (specification
// section 4.1).
module puf_selftest_mux #(
    parameter int unsigned N_STAGES = 64
) (
    input  logic                seq_mux_owner_i,
    input  logic [N_STAGES-1:0] ctrl_challenge_i,
    input  logic                ctrl_delay_sel_i,
    input  logic                ctrl_launch_i,
    input  logic [N_STAGES-1:0] seq_mux_challenge_i,
    input  logic                seq_mux_delay_sel_i,
    input  logic                eval_mux_launch_i,
    output logic [N_STAGES-1:0] puf_challenge_o,
    output logic                puf_delay_sel_o,
    output logic                puf_launch_o
);

  logic [N_STAGES-1:0] mux_owner_mask;

  assign mux_owner_mask = {N_STAGES{seq_mux_owner_i}};

  assign puf_challenge_o = (ctrl_challenge_i & ~mux_owner_mask) |
      (seq_mux_challenge_i & mux_owner_mask);
  assign puf_delay_sel_o = (ctrl_delay_sel_i & ~seq_mux_owner_i) |
      (seq_mux_delay_sel_i & seq_mux_owner_i);
  assign puf_launch_o = (ctrl_launch_i & ~seq_mux_owner_i) | (eval_mux_launch_i & seq_mux_owner_i);

endmodule
