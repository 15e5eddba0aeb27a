// Challenge generator: a 127-bit Fibonacci LFSR, p(x) = x^127 + x^63 + 1,
// that gives N_STAGES new sequence bits per challenge in one cycle
// (specification section 6).
module puf_selftest_lfsr
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 seq_lfsr_load_i,
    input  logic [ST_SEED_W-1:0] csr_lfsr_seed_i,
    input  logic                 seq_lfsr_step_i,
    output logic [ N_STAGES-1:0] lfsr_seq_chal_o
);

  localparam int unsigned EXT_W = ST_SEED_W + N_STAGES;

  // The window holds the last 127 sequence bits, s(m) .. s(m+126).
  logic [ST_SEED_W-1:0] lfsr_window_q;
  logic [ST_SEED_W-1:0] lfsr_window_d;
  logic                 lfsr_window_en;
  logic [    EXT_W-1:0] lfsr_ext;

  // s(t) = s(t-127) ^ s(t-64): the first 64 new bits read the window only,
  // the rest also read new bits, so a step is at most two XOR levels deep.
  always_comb begin
    lfsr_ext = '0;
    lfsr_ext[ST_SEED_W-1:0] = lfsr_window_q;
    for (int i = 0; i < N_STAGES; i++) begin
      lfsr_ext[ST_SEED_W+i] = lfsr_ext[ST_LFSR_TAP+i] ^ lfsr_ext[i];
    end
  end

  assign lfsr_seq_chal_o = lfsr_ext[ST_SEED_W+:N_STAGES];

  always_comb begin
    lfsr_window_en = seq_lfsr_load_i || seq_lfsr_step_i;
    lfsr_window_d  = lfsr_ext[N_STAGES+:ST_SEED_W];
    if (seq_lfsr_load_i) lfsr_window_d = csr_lfsr_seed_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_window_q <= '0;
    end else if (lfsr_window_en) begin
      lfsr_window_q <= lfsr_window_d;
    end
  end

endmodule
