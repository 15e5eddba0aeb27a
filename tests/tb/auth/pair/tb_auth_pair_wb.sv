// Wishbone B4 master of a bench processor: one access at a time (callers
// queue on a lock), request driven after a falling edge, the registered ACK
// or ERR sampled at the next one; an access during or cut by the slave's
// reset returns aborted.
`timescale 1ns / 1ps
module tb_auth_pair_wb #(
    parameter string NAME = "wb"
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        wb_cyc_o,
    output logic        wb_stb_o,
    output logic        wb_we_o,
    output logic [11:0] wb_adr_o,
    output logic [31:0] wb_dat_o,
    output logic [ 3:0] wb_sel_o,
    input  logic [31:0] wb_dat_i,
    input  logic        wb_ack_i,
    input  logic        wb_err_i
);

  bit lock = 1'b0;
  int unsigned protocol_errors = 0;

  initial begin
    wb_cyc_o = 1'b0;
    wb_stb_o = 1'b0;
    wb_we_o  = 1'b0;
    wb_adr_o = '0;
    wb_dat_o = '0;
    wb_sel_o = '0;
  end

  task automatic access (input bit we, input bit [11:0] adr, input bit [31:0] data,
                         output bit [31:0] rdata, output bit err, output bit aborted);
    while (lock) @(negedge clk_i);
    lock    = 1'b1;
    rdata   = '0;
    err     = 1'b0;
    aborted = 1'b0;
    if (rst_ni !== 1'b1) begin
      aborted = 1'b1;
      lock = 1'b0;
      return;
    end
    @(negedge clk_i);
    wb_cyc_o = 1'b1;
    wb_stb_o = 1'b1;
    wb_we_o  = we;
    wb_adr_o = adr;
    wb_dat_o = data;
    wb_sel_o = 4'hF;
    @(negedge clk_i);
    wb_cyc_o = 1'b0;
    wb_stb_o = 1'b0;
    wb_we_o  = 1'b0;
    wb_adr_o = '0;
    wb_dat_o = '0;
    wb_sel_o = '0;
    if (rst_ni !== 1'b1) begin
      aborted = 1'b1;
    end else begin
      rdata = wb_dat_i;
      err   = wb_err_i;
      if (wb_ack_i !== 1'b1 && wb_err_i !== 1'b1) begin
        protocol_errors++;
        $display("TEST FAILED %s: no ACK or ERR for the access at 0x%03h", NAME, adr);
      end
      if (wb_ack_i === 1'b1 && wb_err_i === 1'b1) begin
        protocol_errors++;
        $display("TEST FAILED %s: ACK and ERR together at 0x%03h", NAME, adr);
      end
    end
    lock = 1'b0;
  endtask

endmodule
