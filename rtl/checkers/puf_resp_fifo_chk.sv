// Checker bound into puf_resp_fifo: pointer order and occupancy, write and pop
// legality (two pops, never together), commit, discard, the one-cycle
// visibility lag, the RAM read enable, and the head word and last flag against
// a shadow copy of the entries (sections 8 and 8.1).
module puf_resp_fifo_chk
  import puf_pkg::*;
#(
    parameter int unsigned RESP_FIFO_DEPTH = 8
) (
    input logic                                         clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                         asm_fifo_wr_en_i,
    input logic             [               WORD_W-1:0] asm_fifo_wr_data_i,
    input logic                                         asm_fifo_commit_i,
    input logic                                         asm_fifo_discard_i,
    input logic                                         fifo_asm_full_o,
    input logic                                         fifo_asm_all_pending_o,
    input logic                                         host_fifo_pop_i,
    input logic                                         stream_fifo_pop_i,
    input logic             [               WORD_W-1:0] fifo_host_rdata_o,
    input logic                                         fifo_host_empty_o,
    input puf_stream_word_t                             fifo_stream_head_o,
    input logic             [              LEVEL_W-1:0] fifo_csr_level_o,
    input logic                                         fifo_ram_rd_en,
    input logic             [$clog2(RESP_FIFO_DEPTH):0] fifo_rd_ptr_q,
    input logic             [$clog2(RESP_FIFO_DEPTH):0] fifo_wr_ptr_q,
    input logic             [$clog2(RESP_FIFO_DEPTH):0] fifo_commit_ptr_q,
    input logic             [$clog2(RESP_FIFO_DEPTH):0] fifo_commit_vis_q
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

  localparam int unsigned ADDR_W = $clog2(RESP_FIFO_DEPTH);

  // Shadow copy of every entry's word and last flag, written by the rules of
  // section 8.1 (a commit without a write marks the newest pending word).
  logic [WORD_W-1:0] chk_data_q  [RESP_FIFO_DEPTH];
  logic              chk_last_q  [RESP_FIFO_DEPTH];
  logic              chk_write;
  logic              chk_commit;
  logic              chk_any_pop;
  logic [ADDR_W-1:0] chk_wr_addr;
  logic [ADDR_W-1:0] chk_rd_addr;

  assign chk_write   = asm_fifo_wr_en_i && !fifo_asm_full_o && !asm_fifo_discard_i;
  assign chk_commit  = asm_fifo_commit_i && !asm_fifo_discard_i;
  assign chk_any_pop = host_fifo_pop_i || stream_fifo_pop_i;
  assign chk_wr_addr = fifo_wr_ptr_q[ADDR_W-1:0];
  assign chk_rd_addr = fifo_rd_ptr_q[ADDR_W-1:0];

  // Simulation model only: the array is not reset, as the RAM is not.
  always_ff @(posedge clk_i) begin
    if (chk_write) begin
      chk_data_q[chk_wr_addr] <= asm_fifo_wr_data_i;
      chk_last_q[chk_wr_addr] <= chk_commit;
    end else if (chk_commit && (fifo_wr_ptr_q != fifo_commit_ptr_q)) begin
      chk_last_q[chk_wr_addr-ADDR_W'(1)] <= 1'b1;
    end
  end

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_any_pop |-> !fifo_host_empty_o)
  else $error("puf_resp_fifo_chk: pop with no visible committed word");

  a_pops_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(host_fifo_pop_i && stream_fifo_pop_i))
  else $error("puf_resp_fifo_chk: host and stream pop in the same cycle");

  // The RAMs read only when the head can change: at a pop and while no
  // committed word is visible; otherwise the read registers hold.
  a_read_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_ram_rd_en == (chk_any_pop || fifo_host_empty_o))
  else $error("puf_resp_fifo_chk: RAM read enable not from a pop or an empty FIFO");

  a_head_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fifo_ram_rd_en |=> $stable(
      fifo_stream_head_o
  ))
  else $error("puf_resp_fifo_chk: head changed without a read");

  a_head_views :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_stream_head_o.data == fifo_host_rdata_o)
  else $error("puf_resp_fifo_chk: stream head and host head differ");

  // The visible head is the oldest committed entry, with its last flag.
  a_head_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fifo_host_empty_o |-> fifo_host_rdata_o == chk_data_q[chk_rd_addr])
  else $error("puf_resp_fifo_chk: head word is not the oldest committed entry");

  a_head_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fifo_host_empty_o |-> fifo_stream_head_o.last == chk_last_q[chk_rd_addr])
  else $error("puf_resp_fifo_chk: head last flag wrong");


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
      fifo_rd_ptr_q + (chk_any_pop ? PTR_ONE : '0)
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
      fifo_stream_head_o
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
