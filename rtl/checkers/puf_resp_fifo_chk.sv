// Checker bound into puf_resp_fifo: pointer order and occupancy, write and pop
// legality, commit, discard and the one-cycle visibility lag of section 8.
module puf_resp_fifo_chk
  import puf_pkg::*;
#(
    parameter int unsigned RESP_FIFO_DEPTH = 8
) (
    input logic                             clk_i,
    // The reset is both the model flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                             asm_fifo_wr_en_i,
    input logic [               WORD_W-1:0] asm_fifo_wr_data_i,
    input logic                             asm_fifo_commit_i,
    input logic                             asm_fifo_discard_i,
    input logic                             fifo_asm_full_o,
    input logic                             fifo_asm_all_pending_o,
    input logic                             host_fifo_pop_i,
    input logic [               WORD_W-1:0] fifo_host_rdata_o,
    input logic                             fifo_host_empty_o,
    input logic [              LEVEL_W-1:0] fifo_csr_level_o,
    input logic [$clog2(RESP_FIFO_DEPTH):0] fifo_rd_ptr_q,
    input logic [$clog2(RESP_FIFO_DEPTH):0] fifo_wr_ptr_q,
    input logic [$clog2(RESP_FIFO_DEPTH):0] fifo_commit_ptr_q,
    input logic [$clog2(RESP_FIFO_DEPTH):0] fifo_commit_vis_q
);

  // Same pointer width as the unit: address bits plus one wrap bit.
  localparam int unsigned PTR_W = $clog2(RESP_FIFO_DEPTH) + 1;
  localparam logic [PTR_W-1:0] PTR_DEPTH = PTR_W'(RESP_FIFO_DEPTH);
  localparam logic [PTR_W-1:0] PTR_ONE = PTR_W'(1);

  // Distances in modular pointer arithmetic.
  logic [PTR_W-1:0] chk_committed;
  logic [PTR_W-1:0] chk_pending;
  logic [PTR_W-1:0] chk_occupancy;
  logic [PTR_W-1:0] chk_visible;

  assign chk_committed = fifo_commit_ptr_q - fifo_rd_ptr_q;
  assign chk_pending   = fifo_wr_ptr_q - fifo_commit_ptr_q;
  assign chk_occupancy = fifo_wr_ptr_q - fifo_rd_ptr_q;
  assign chk_visible   = fifo_commit_vis_q - fifo_rd_ptr_q;

  // rd <= commit <= wr in modular order: the two partial distances add up to
  // the total without passing the depth.
  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chk_committed <= PTR_DEPTH) && (chk_pending <= PTR_DEPTH) &&
      ((PTR_W + 1)'(chk_committed) + (PTR_W + 1)'(chk_pending) == (PTR_W + 1)'(chk_occupancy)))
  else $error("puf_resp_fifo_chk: pointers out of order");

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_occupancy <= PTR_DEPTH)
  else $error("puf_resp_fifo_chk: occupancy above the depth");

  a_visible_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_visible <= chk_committed)
  else $error("puf_resp_fifo_chk: visible pointer ahead of the committed pointer");

  a_full_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_asm_full_o == (chk_occupancy == PTR_DEPTH))
  else $error("puf_resp_fifo_chk: full flag wrong");

  a_all_pending_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_asm_all_pending_o == (fifo_asm_full_o && (chk_committed == '0)))
  else $error("puf_resp_fifo_chk: all-pending flag wrong");

  a_no_write_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asm_fifo_wr_en_i |-> !fifo_asm_full_o)
  else $error("puf_resp_fifo_chk: write while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_fifo_pop_i |-> !fifo_host_empty_o)
  else $error("puf_resp_fifo_chk: pop with no visible committed word");

  a_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asm_fifo_discard_i |=> (fifo_wr_ptr_q == $past(
      fifo_commit_ptr_q
  )) && $stable(
      fifo_commit_ptr_q
  ))
  else $error("puf_resp_fifo_chk: discard moved more than the pending pointer");

  a_write_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !asm_fifo_discard_i |=> fifo_wr_ptr_q == $past(
      fifo_wr_ptr_q + PTR_W'(asm_fifo_wr_en_i)
  ))
  else $error("puf_resp_fifo_chk: pending pointer moved without a write");

  a_commit_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asm_fifo_commit_i && !asm_fifo_discard_i |=> fifo_commit_ptr_q == fifo_wr_ptr_q)
  else $error("puf_resp_fifo_chk: commit did not include every pending word");

  a_commit_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !asm_fifo_commit_i |=> $stable(
      fifo_commit_ptr_q
  ))
  else $error("puf_resp_fifo_chk: committed pointer moved without a commit");

  a_read_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> fifo_rd_ptr_q == $past(
      fifo_rd_ptr_q + (host_fifo_pop_i ? PTR_ONE : '0)
  ))
  else $error("puf_resp_fifo_chk: read pointer moved without a pop");

  a_visibility_lag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> fifo_commit_vis_q == $past(
      fifo_commit_ptr_q
  ))
  else $error("puf_resp_fifo_chk: commit not shown exactly one cycle later");

  a_host_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fifo_host_empty_o == (chk_visible == '0)) &&
      (fifo_csr_level_o == LEVEL_W'(chk_visible)))
  else $error("puf_resp_fifo_chk: empty or level not from the visible pointer");

  a_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fifo_host_empty_o |-> !$isunknown(
      fifo_host_rdata_o
  ))
  else $error("puf_resp_fifo_chk: head word X while not empty");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fifo_asm_full_o, fifo_asm_all_pending_o, fifo_host_empty_o, fifo_csr_level_o}
  ))
  else $error("puf_resp_fifo_chk: flag or level X after reset");

  a_write_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asm_fifo_wr_en_i |-> !$isunknown(
      asm_fifo_wr_data_i
  ))
  else $error("puf_resp_fifo_chk: written word X");

endmodule
