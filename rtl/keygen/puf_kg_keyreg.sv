// puf_keygen key register: the only copy of a released key, loaded from the
// digest of the key message at a command's completion and cleared by the
// consumer's acknowledge, KEY_CLEAR, a command start or reset; the key only
// changes at an edge at which no consumer may take it (key generator
// specification section 14).
module puf_kg_keyreg
  import puf_keygen_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                fsm_key_load_i,
    input  logic [KG_KEY_W-1:0] sha_key_digest_i,
    input  logic                csr_key_revoke_i,
    input  logic                csr_key_clear_i,
    input  logic                key_ack_i,
    output logic                key_valid_o,
    output logic [KG_KEY_W-1:0] key_o,
    output logic                key_csr_valid_o
);

  logic                key_valid_q;
  logic [KG_KEY_W-1:0] key_q;
  logic                key_acked;
  logic                key_drop;
  logic                key_clear;
  logic                key_load;
  logic                key_valid_en;
  logic                key_en;

  // A consumer takes key_o at an edge whose preceding cycle has key_valid_o
  // high and its own acknowledge low, so key_o must not change at such an
  // edge: a host clear or a start first drops key_valid_o (revoke, in the CTRL
  // write's acceptance cycle) and clears key_o one edge later (the registered
  // clear). An acknowledged key clears both at once, as the consumer has it.
  // A clear at the load edge wins: a key cleared by the host is not released.
  assign key_acked = key_valid_q && key_ack_i;
  assign key_drop = csr_key_revoke_i || csr_key_clear_i || key_acked;
  assign key_clear = csr_key_clear_i || key_acked;
  assign key_load = fsm_key_load_i && !csr_key_revoke_i && !csr_key_clear_i;
  assign key_valid_en = key_drop || fsm_key_load_i;
  assign key_en = key_clear || key_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else if (key_valid_en) begin
      key_valid_q <= !key_drop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else if (key_en) begin
      key_q <= key_clear ? '0 : sha_key_digest_i;
    end
  end

  assign key_valid_o = key_valid_q;
  assign key_o = key_q;
  assign key_csr_valid_o = key_valid_q;

endmodule
