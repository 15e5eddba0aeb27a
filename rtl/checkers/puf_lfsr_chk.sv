// Bound checker of puf_lfsr: loads, the Galois shift of specification
// section 5.1 recomputed bit by bit, zeroize, hold and the zero detects.
// Simulation and formal only.
module puf_lfsr_chk
  import puf_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                seq_lfsr_poly_load_i,
    input logic [N_STAGES-1:0] csr_lfsr_poly_i,
    input logic                seq_lfsr_seed_load_i,
    input logic [N_STAGES-1:0] csr_lfsr_seed_i,
    input logic                stage_lfsr_shift_i,
    input logic                seq_all_zeroize_i,
    input logic [N_STAGES-1:0] lfsr_mix_state_o,
    input logic [N_STAGES-1:0] lfsr_mix_state_next_o,
    input logic                lfsr_seq_poly_in_zero_o,
    input logic                lfsr_seq_seed_in_zero_o,
    input logic                lfsr_seq_taps_zero_o,
    input logic                lfsr_seq_state_zero_o,
    input logic [N_STAGES-1:0] lfsr_taps_q,
    input logic [N_STAGES-1:0] lfsr_state_q
);

  logic [N_STAGES-1:0] chk_shifted;

  // q'(0) = g0 & q(n-1), q'(i) = q(i-1) ^ (g(i) & q(n-1)), written as a
  // shift and a conditional XOR (a per-bit generate of the same formula was
  // mis-evaluated by Verilator 5.052 at N_STAGES 36).
  assign chk_shifted = (lfsr_state_q << 1) ^ (lfsr_state_q[N_STAGES-1] ? lfsr_taps_q : '0);

  a_state_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lfsr_mix_state_o == lfsr_state_q);
  a_next_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lfsr_mix_state_next_o == chk_shifted);

  a_zeroize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_zeroize_i |=> lfsr_state_q == '0 && lfsr_taps_q == '0);
  a_poly_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_lfsr_poly_load_i && !seq_all_zeroize_i |=> lfsr_taps_q == $past(
      csr_lfsr_poly_i
  ));
  a_taps_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seq_lfsr_poly_load_i && !seq_all_zeroize_i |=> $stable(
      lfsr_taps_q
  ));
  a_seed_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_lfsr_seed_load_i && !seq_all_zeroize_i |=> lfsr_state_q == $past(
      csr_lfsr_seed_i
  ));
  a_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_lfsr_shift_i && !seq_lfsr_seed_load_i && !seq_all_zeroize_i
    |=> lfsr_state_q == $past(
      chk_shifted
  ));
  a_state_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stage_lfsr_shift_i && !seq_lfsr_seed_load_i && !seq_all_zeroize_i |=> $stable(
      lfsr_state_q
  ));

  // With g0 = 1, multiplication by x is invertible modulo f, so a shift never
  // turns a nonzero state into zero.
  a_nonzero_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_lfsr_shift_i && !seq_lfsr_seed_load_i && !seq_all_zeroize_i &&
    lfsr_taps_q[0] && lfsr_state_q != '0 |=> lfsr_state_q != '0);

  a_zero_detects :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lfsr_seq_poly_in_zero_o == (csr_lfsr_poly_i == '0) &&
    lfsr_seq_seed_in_zero_o == (csr_lfsr_seed_i == '0) &&
    lfsr_seq_taps_zero_o == (lfsr_taps_q == '0) && lfsr_seq_state_zero_o == (lfsr_state_q == '0));

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({lfsr_taps_q, lfsr_state_q}));

endmodule
