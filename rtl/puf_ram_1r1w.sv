// Register-file RAM with one write port and one synchronous read port; every
// program and response store in the block goes through this wrapper so that a
// macro can replace the flop array in one place.
module puf_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] ram_rd_data_q;

  // The storage array is not reset: its contents survive reset, as a RAM
  // macro's would.
  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
  end

  // Non-blocking update: a read of the address written at the same edge
  // returns the old word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_rd_data_q <= '0;
    end else if (rd_en_i) begin
      ram_rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = ram_rd_data_q;

endmodule
