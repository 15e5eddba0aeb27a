// Proof properties of puf_kg_csr: a start request is a flop set by a CTRL write
// with exactly one start bit accepted in a cycle without BUSY, never both
// commands, an abort only after a BUSY cycle, and the key port cleared at every
// start (key generator specification sections 10.1 and 12.2). Verilator checks
// the same properties as concurrent assertions.
module puf_kg_csr_prop
  import puf_keygen_pkg::*;
(
    input logic           clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the write strobe, select and command bits of a request and BUSY
    // of the status are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input kg_csr_req_t    host_csr_req_i,
    input kg_fsm_status_t fsm_csr_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           csr_host_busy_o,
    input logic           csr_fsm_enroll_o,
    input logic           csr_fsm_reconstruct_o,
    input logic           csr_fsm_abort_o,
    input logic           csr_key_clear_o
);

  logic         prop_busy_q;  // BUSY in the last cycle
  logic         prop_ctrl_q;  // a CTRL write was accepted in the last cycle
  // The reserved bits of the write data are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  kg_ctrl_reg_t prop_ctrl_data_q;  // ... with this data
  /* verilator lint_on UNUSEDSIGNAL */

  logic         prop_start;

  assign prop_start = csr_fsm_enroll_o || csr_fsm_reconstruct_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_busy_q      <= 1'b0;
      prop_ctrl_q      <= 1'b0;
      prop_ctrl_data_q <= '0;
    end else begin
      prop_busy_q      <= fsm_csr_status_i.busy;
      prop_ctrl_q      <= host_csr_req_i.wr && (host_csr_req_i.sel == KG_CSR_CTRL);
      prop_ctrl_data_q <= kg_ctrl_reg_t'(host_csr_req_i.wdata);
    end
  end

`ifdef FORMAL
  // The proof starts in reset, as the block does at power-up. This flop is
  // read by the solver only; its initial value stands for that first cycle.
  /* verilator lint_off PROCASSINIT */
  logic prop_init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) prop_init_q <= 1'b0;
  always_comb begin
    if (prop_init_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni) begin
      // A start only after a cycle without BUSY, one command at a time.
      if (prop_start) a_start_after_idle : assert (!prop_busy_q);
      a_start_one : assert (!(csr_fsm_enroll_o && csr_fsm_reconstruct_o));
      // Each request is the registered action of the last cycle's CTRL write.
      if (csr_fsm_enroll_o) a_enroll_written : assert (prop_ctrl_q && prop_ctrl_data_q.enroll);
      if (csr_fsm_reconstruct_o)
        a_reconstruct_written : assert (prop_ctrl_q && prop_ctrl_data_q.reconstruct);
      if (prop_ctrl_q && !prop_busy_q && (prop_ctrl_data_q.enroll != prop_ctrl_data_q.reconstruct))
        a_written_starts : assert (prop_start);
      if (csr_fsm_abort_o)
        a_abort_busy : assert (prop_busy_q && prop_ctrl_q && prop_ctrl_data_q.abort_cmd);
      if (csr_fsm_abort_o) a_abort_alone : assert (!prop_start);
      // The key port clears at every start edge.
      if (prop_start) a_start_clears_key : assert (csr_key_clear_o);
      a_busy_is_status : assert (csr_host_busy_o == fsm_csr_status_i.busy);
    end
  end
`else
  a_start_after_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_start |-> !prop_busy_q)
  else $error("puf_kg_csr_prop: start request after a BUSY cycle");

  a_start_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(csr_fsm_enroll_o && csr_fsm_reconstruct_o))
  else $error("puf_kg_csr_prop: both start requests at once");

  a_enroll_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_fsm_enroll_o |-> prop_ctrl_q && prop_ctrl_data_q.enroll)
  else $error("puf_kg_csr_prop: ENROLL request without its CTRL write");

  a_reconstruct_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_fsm_reconstruct_o |-> prop_ctrl_q && prop_ctrl_data_q.reconstruct)
  else $error("puf_kg_csr_prop: RECONSTRUCT request without its CTRL write");

  a_written_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_ctrl_q && !prop_busy_q && (prop_ctrl_data_q.enroll != prop_ctrl_data_q.reconstruct)
      |-> prop_start)
  else $error("puf_kg_csr_prop: CTRL write with one start bit while idle did not start");

  a_abort_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_fsm_abort_o |-> prop_busy_q && prop_ctrl_q && prop_ctrl_data_q.abort_cmd)
  else $error("puf_kg_csr_prop: abort request without ABORT written while BUSY");

  a_abort_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_fsm_abort_o |-> !prop_start)
  else $error("puf_kg_csr_prop: abort and start requests together");

  a_start_clears_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_start |-> csr_key_clear_o)
  else $error("puf_kg_csr_prop: start request without the key port's clear");

  a_busy_is_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_host_busy_o == fsm_csr_status_i.busy)
  else $error("puf_kg_csr_prop: host busy differs from STATUS.BUSY");
`endif

endmodule
