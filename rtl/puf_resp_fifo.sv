// Response FIFO with a pending and a committed write pointer: only committed
// words reach the host, and a discard drops every pending word at once
// (specification section 8).
module puf_resp_fifo
  import puf_pkg::*;
#(
    parameter int unsigned RESP_FIFO_DEPTH = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               asm_fifo_wr_en_i,
    input  logic [ WORD_W-1:0] asm_fifo_wr_data_i,
    input  logic               asm_fifo_commit_i,
    input  logic               asm_fifo_discard_i,
    output logic               fifo_asm_full_o,
    output logic               fifo_asm_all_pending_o,
    input  logic               host_fifo_pop_i,
    output logic [ WORD_W-1:0] fifo_host_rdata_o,
    output logic               fifo_host_empty_o,
    output logic [LEVEL_W-1:0] fifo_csr_level_o
);

  // Pointers carry one wrap bit above the RAM address, so a full FIFO and an
  // empty one differ.
  localparam int unsigned ADDR_W = $clog2(RESP_FIFO_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam logic [PTR_W-1:0] PTR_DEPTH = PTR_W'(RESP_FIFO_DEPTH);
  localparam logic [PTR_W-1:0] PTR_ONE = PTR_W'(1);

  logic [ PTR_W-1:0] fifo_rd_ptr_q;
  logic [ PTR_W-1:0] fifo_rd_ptr_d;
  logic              fifo_rd_ptr_en;
  logic [ PTR_W-1:0] fifo_wr_ptr_q;
  logic [ PTR_W-1:0] fifo_wr_ptr_d;
  logic              fifo_wr_ptr_en;
  logic [ PTR_W-1:0] fifo_commit_ptr_q;
  logic [ PTR_W-1:0] fifo_commit_ptr_d;
  logic              fifo_commit_ptr_en;
  logic [ PTR_W-1:0] fifo_commit_vis_q;
  logic [ADDR_W-1:0] fifo_ram_rd_addr;

  logic [ PTR_W-1:0] fifo_wr_ptr_next;
  logic [ PTR_W-1:0] fifo_occupancy;
  logic [ PTR_W-1:0] fifo_visible_level;
  logic              fifo_write;
  logic              fifo_pop;

  assign fifo_occupancy = fifo_wr_ptr_q - fifo_rd_ptr_q;
  assign fifo_asm_full_o = (fifo_occupancy == PTR_DEPTH);
  assign fifo_asm_all_pending_o = fifo_asm_full_o && (fifo_commit_ptr_q == fifo_rd_ptr_q);

  // A discard wins over a write in the same cycle: the word belongs to the
  // response being dropped.
  assign fifo_write = asm_fifo_wr_en_i && !fifo_asm_full_o && !asm_fifo_discard_i;
  assign fifo_wr_ptr_next = fifo_wr_ptr_q + PTR_ONE;

  always_comb begin
    fifo_wr_ptr_en     = 1'b0;
    fifo_wr_ptr_d      = fifo_wr_ptr_q;
    fifo_commit_ptr_en = 1'b0;
    fifo_commit_ptr_d  = fifo_commit_ptr_q;
    if (asm_fifo_discard_i) begin
      fifo_wr_ptr_en = 1'b1;
      fifo_wr_ptr_d  = fifo_commit_ptr_q;
    end else begin
      if (fifo_write) begin
        fifo_wr_ptr_en = 1'b1;
        fifo_wr_ptr_d  = fifo_wr_ptr_next;
      end
      // A commit in the same cycle as a write includes that word.
      if (asm_fifo_commit_i) begin
        fifo_commit_ptr_en = 1'b1;
        fifo_commit_ptr_d  = fifo_write ? fifo_wr_ptr_next : fifo_wr_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= '0;
    end else if (fifo_wr_ptr_en) begin
      fifo_wr_ptr_q <= fifo_wr_ptr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_commit_ptr_q <= '0;
    end else if (fifo_commit_ptr_en) begin
      fifo_commit_ptr_q <= fifo_commit_ptr_d;
    end
  end

  // The host sees a commit one cycle late: by then the RAM read register has
  // re-read the head, so a word written at the commit edge is shown correctly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_commit_vis_q <= '0;
    end else begin
      fifo_commit_vis_q <= fifo_commit_ptr_q;
    end
  end

  assign fifo_host_empty_o = (fifo_commit_vis_q == fifo_rd_ptr_q);
  assign fifo_pop = host_fifo_pop_i && !fifo_host_empty_o;
  assign fifo_rd_ptr_en = fifo_pop;
  assign fifo_rd_ptr_d = fifo_rd_ptr_q + PTR_ONE;
  assign fifo_ram_rd_addr = fifo_pop ? fifo_rd_ptr_d[ADDR_W-1:0] : fifo_rd_ptr_q[ADDR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_ptr_q <= '0;
    end else if (fifo_rd_ptr_en) begin
      fifo_rd_ptr_q <= fifo_rd_ptr_d;
    end
  end

  assign fifo_visible_level = fifo_commit_vis_q - fifo_rd_ptr_q;
  assign fifo_csr_level_o   = LEVEL_W'(fifo_visible_level);

  // The read port follows the next read pointer every cycle, so the head word
  // is shown ahead one cycle after any pointer move.
  puf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(RESP_FIFO_DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (fifo_write),
      .wr_addr_i(fifo_wr_ptr_q[ADDR_W-1:0]),
      .wr_data_i(asm_fifo_wr_data_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(fifo_ram_rd_addr),
      .rd_data_o(fifo_host_rdata_o)
  );

endmodule
