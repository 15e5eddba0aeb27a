// Galois LFSR for the challenge sequence: taps g and state Q, loads from the
// CHALLENGE and POLY registers, one shift per challenge, all-zero detects.
// Conventions as in the specification, section 5.1.
module puf_lfsr
  import puf_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                seq_lfsr_poly_load_i,
    input  logic [N_STAGES-1:0] csr_lfsr_poly_i,
    input  logic                seq_lfsr_seed_load_i,
    input  logic [N_STAGES-1:0] csr_lfsr_seed_i,
    input  logic                stage_lfsr_shift_i,
    input  logic                seq_all_zeroize_i,
    output logic [N_STAGES-1:0] lfsr_mix_state_o,
    output logic [N_STAGES-1:0] lfsr_mix_state_next_o,
    output logic                lfsr_seq_poly_in_zero_o,
    output logic                lfsr_seq_seed_in_zero_o,
    output logic                lfsr_seq_taps_zero_o,
    output logic                lfsr_seq_state_zero_o
);

  if (N_STAGES < 32 || N_STAGES > 128 || (N_STAGES % 4) != 0) begin : gen_bad_n_stages
    $error("N_STAGES must be a multiple of 4 from 32 to 128");
  end

  logic [N_STAGES-1:0] lfsr_taps_q;
  logic [N_STAGES-1:0] lfsr_taps_d;
  logic                lfsr_taps_en;
  logic [N_STAGES-1:0] lfsr_state_q;
  logic [N_STAGES-1:0] lfsr_state_d;
  logic                lfsr_state_en;
  logic [N_STAGES-1:0] lfsr_state_shifted;

  // Multiply by x modulo f: the top bit leaves and is folded back through the
  // taps, one XOR level on every bit.
  assign lfsr_state_shifted = {lfsr_state_q[N_STAGES-2:0], 1'b0}
                            ^ (lfsr_taps_q & {N_STAGES{lfsr_state_q[N_STAGES-1]}});

  // Zeroize wins over a load; a load wins over a shift.
  assign lfsr_taps_en = seq_all_zeroize_i | seq_lfsr_poly_load_i;
  assign lfsr_taps_d = seq_all_zeroize_i ? '0 : csr_lfsr_poly_i;

  assign lfsr_state_en = seq_all_zeroize_i | seq_lfsr_seed_load_i | stage_lfsr_shift_i;
  always_comb begin
    if (seq_all_zeroize_i) begin
      lfsr_state_d = '0;
    end else if (seq_lfsr_seed_load_i) begin
      lfsr_state_d = csr_lfsr_seed_i;
    end else begin
      lfsr_state_d = lfsr_state_shifted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_taps_q <= '0;
    end else if (lfsr_taps_en) begin
      lfsr_taps_q <= lfsr_taps_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_state_q <= '0;
    end else if (lfsr_state_en) begin
      lfsr_state_q <= lfsr_state_d;
    end
  end

  assign lfsr_mix_state_o        = lfsr_state_q;
  assign lfsr_mix_state_next_o   = lfsr_state_shifted;

  // Zero detects are OR trees.
  assign lfsr_seq_poly_in_zero_o = ~|csr_lfsr_poly_i;
  assign lfsr_seq_seed_in_zero_o = ~|csr_lfsr_seed_i;
  assign lfsr_seq_taps_zero_o    = ~|lfsr_taps_q;
  assign lfsr_seq_state_zero_o   = ~|lfsr_state_q;

endmodule
