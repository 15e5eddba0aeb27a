// Bound checker of the puf_keygen top: the key port is valid only after a
// completed command, 0 while not valid but for the cycle after a KEY_CLEAR or
// start drops it, and never changes at a consumer's take edge; no key after an
// error, every datapath secret zero after a zeroize, and the last response word
// to key latency of section 16 for both commands. Simulation and formal only.
module puf_keygen_top_chk
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) (
    input logic                            clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                            resp_valid_i,
    input logic                            resp_ready_o,
    input logic                            key_valid_o,
    input logic           [  KG_KEY_W-1:0] key_o,
    input logic                            key_ack_i,
    input logic                            fsm_csr_done,
    input logic                            fsm_csr_error,
    input logic                            fsm_all_zeroize,
    input logic           [  KG_KEY_W-1:0] sha_fsm_digest,
    input logic           [   KG_CW_W-1:0] rep_cw,
    input logic           [KG_INNER_W-1:0] rep_csr_inner,
    // Only the busy flag and the command of STATUS are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kg_fsm_status_t                  fsm_csr_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Cycles after the edge of the last response word (section 16), and the
  // target they are bound by.
  localparam int unsigned RECON_BUDGET = 227 + 84 * kg_mid_blocks(REP_LEN);
  localparam int unsigned ENROLL_BUDGET = 142 + 84 * kg_mid_blocks(REP_LEN);
  localparam int unsigned LATENCY_TARGET = 1000;

  if (RECON_BUDGET > LATENCY_TARGET || ENROLL_BUDGET > LATENCY_TARGET) begin : gen_budget_check
    $error("key generator latency budget above the 1,000-cycle target");
  end

  logic [11:0] chk_since_resp_q;
  logic        chk_valid_q;  // key_valid_o in the last cycle
  logic        chk_ack_q;  // key_ack_i in the last cycle
  logic        chk_key_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_since_resp_q <= '0;
    end else if (resp_valid_i && resp_ready_o) begin
      chk_since_resp_q <= 12'd1;
    end else if (chk_since_resp_q != '0 && chk_since_resp_q != '1) begin
      chk_since_resp_q <= chk_since_resp_q + 12'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
      chk_ack_q   <= 1'b0;
    end else begin
      chk_valid_q <= key_valid_o;
      chk_ack_q   <= key_ack_i;
    end
  end

  // A KEY_CLEAR or a start drops key_valid_o one edge before it clears key_o
  // (section 14), so in the cycle after a fall without an acknowledge key_o
  // may still show the old key; a_key_stable_for_consumer holds it there.
  assign chk_key_kept = !key_valid_o && chk_valid_q && !chk_ack_q;

  a_key_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !key_valid_o && !chk_key_kept |-> key_o == '0);
  // The consumer takes key_o at an edge whose preceding cycle has key_valid_o
  // high and key_ack_i low; key_o must not change at such an edge.
  a_key_stable_for_consumer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o && !key_ack_i |=> $stable(
      key_o
  ));
  a_key_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      key_valid_o
  ) |-> $past(
      fsm_csr_done
  ));
  a_no_key_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_csr_error |=> !key_valid_o);
  a_no_key_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_status.busy && !fsm_csr_done |=> !key_valid_o || !fsm_csr_status.busy);
  a_secrets_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_all_zeroize |=> sha_fsm_digest == '0 && rep_cw == '0 && rep_csr_inner == '0);
  a_recon_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      key_valid_o
  ) && fsm_csr_status.cmd == KG_CMD_RECONSTRUCT |-> 32'(chk_since_resp_q) == RECON_BUDGET);
  a_enroll_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      key_valid_o
  ) && fsm_csr_status.cmd == KG_CMD_ENROLL |-> 32'(chk_since_resp_q) == ENROLL_BUDGET);

endmodule
