// Bound checker of puf_prog_mem: read-port ownership, no host write while the
// sequencer owns the store, and the read register against a shadow copy of
// the program (old data on a same-address collision).
module puf_prog_mem_chk
  import puf_pkg::*;
#(
    parameter int unsigned PROG_DEPTH = 32
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input puf_prog_req_t                          host_prog_req_i,
    input logic          [            WORD_W-1:0] prog_host_rdata_o,
    input logic                                   seq_prog_sel_i,
    input logic                                   seq_prog_rd_i,
    input logic          [$clog2(PROG_DEPTH)-1:0] seq_prog_addr_i,
    input logic          [            WORD_W-1:0] prog_seq_rdata_o,
    // Internal signals of puf_prog_mem
    input logic                                   prog_ram_wr_en,
    input logic                                   prog_ram_rd_en,
    input logic          [$clog2(PROG_DEPTH)-1:0] prog_ram_rd_addr
);

  localparam int unsigned PC_W = $clog2(PROG_DEPTH);

  logic [WORD_W-1:0] chk_shadow_q[PROG_DEPTH];
  logic [PROG_DEPTH-1:0] chk_shadow_valid_q;
  logic [WORD_W-1:0] chk_exp_rdata_q;
  logic chk_exp_valid_q;

  // Shadow copy of the program; entries never written since reset are not
  // compared (the array is not reset).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_shadow_valid_q <= '0;
      chk_exp_rdata_q <= '0;
      chk_exp_valid_q <= 1'b1;
    end else begin
      if (prog_ram_rd_en) begin
        chk_exp_rdata_q <= chk_shadow_q[prog_ram_rd_addr];
        chk_exp_valid_q <= chk_shadow_valid_q[prog_ram_rd_addr];
      end
      if (prog_ram_wr_en) begin
        chk_shadow_q[host_prog_req_i.addr[PC_W-1:0]] <= host_prog_req_i.wdata;
        chk_shadow_valid_q[host_prog_req_i.addr[PC_W-1:0]] <= 1'b1;
      end
    end
  end

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_no_host_write_while_seq_owns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(prog_ram_wr_en && seq_prog_sel_i));
  a_no_host_read_while_seq_owns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(host_prog_req_i.rd && seq_prog_sel_i));
  a_host_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_prog_req_i.wr || host_prog_req_i.rd |-> 32'(host_prog_req_i.addr) < PROG_DEPTH);
  a_write_from_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prog_ram_wr_en == host_prog_req_i.wr);
  a_seq_owns_read_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_prog_sel_i |-> (prog_ram_rd_en == seq_prog_rd_i) && (prog_ram_rd_addr == seq_prog_addr_i));
  a_host_owns_read_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_prog_sel_i |-> (prog_ram_rd_en == host_prog_req_i.rd) &&
      (prog_ram_rd_addr == host_prog_req_i.addr[PC_W-1:0]));
  a_outputs_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prog_host_rdata_o == prog_seq_rdata_o);
  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_exp_valid_q |-> prog_seq_rdata_o == chk_exp_rdata_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
