// Program store: one PROG_DEPTH x 32 RAM. The host owns the write port; the
// read port belongs to the sequencer while it selects it, else to the host.
// Both read outputs are the RAM read register.
module puf_prog_mem
  import puf_pkg::*;
#(
    parameter int unsigned PROG_DEPTH = 32
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Host interface
    // The request's address field is wider than the program index; its upper
    // bits are zero for every legal access (the host interface decodes them).
    /* verilator lint_off UNUSEDSIGNAL */
    input  puf_prog_req_t                          host_prog_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [            WORD_W-1:0] prog_host_rdata_o,
    // Sequencer
    input  logic                                   seq_prog_sel_i,
    input  logic                                   seq_prog_rd_i,
    input  logic          [$clog2(PROG_DEPTH)-1:0] seq_prog_addr_i,
    output logic          [            WORD_W-1:0] prog_seq_rdata_o
);

  localparam int unsigned PC_W = $clog2(PROG_DEPTH);

  logic              prog_ram_wr_en;
  logic [  PC_W-1:0] prog_ram_wr_addr;
  logic              prog_ram_rd_en;
  logic [  PC_W-1:0] prog_ram_rd_addr;
  logic [WORD_W-1:0] prog_ram_rd_data;

  assign prog_ram_wr_en   = host_prog_req_i.wr;
  assign prog_ram_wr_addr = host_prog_req_i.addr[PC_W-1:0];
  assign prog_ram_rd_en   = seq_prog_sel_i ? seq_prog_rd_i : host_prog_req_i.rd;
  assign prog_ram_rd_addr = seq_prog_sel_i ? seq_prog_addr_i : host_prog_req_i.addr[PC_W-1:0];

  puf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(PROG_DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (prog_ram_wr_en),
      .wr_addr_i(prog_ram_wr_addr),
      .wr_data_i(host_prog_req_i.wdata),
      .rd_en_i  (prog_ram_rd_en),
      .rd_addr_i(prog_ram_rd_addr),
      .rd_data_o(prog_ram_rd_data)
  );

  assign prog_host_rdata_o = prog_ram_rd_data;
  assign prog_seq_rdata_o  = prog_ram_rd_data;

endmodule
