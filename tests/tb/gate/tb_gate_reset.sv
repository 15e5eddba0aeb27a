// Gate-level reset check of a block's synthesized netlist (make gate): from
// unknown flop values, reset alone (no clock edge yet) must make every flop
// with a reset known, every output must be known, and an ID read over
// Wishbone must return the ID register. gate_ports.svh (run_gate.py, per
// netlist) declares the ports and the checks; FLOP_X lines are classified there.
`timescale 1ns / 1ps
module tb_gate_reset;

  localparam real CLK_PERIOD_NS = 2.5;
  localparam int RESET_CYCLES = 4;
  localparam int SETTLE_CYCLES = 20;

  reg clk = 1'b0;
  reg clk_run = 1'b0;
  reg rst_n = 1'b0;
  integer errors = 0;
  integer cycle;

  `include "gate_ports.svh"

  always #(CLK_PERIOD_NS / 2) if (clk_run) clk = ~clk;

  initial begin
    wb_sel_i = '1;
    // Reset asserted from time 0 with every flop unknown and the clock still:
    // only the asynchronous reset can make a flop known.
    #1;
    check_flops("in_reset");
    check_outputs("in reset, no clock");
    clk_run = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    check_flops("in_reset");
    check_outputs("in reset");
    list_plain("in reset");
    #0.3 rst_n = 1'b1;
    for (cycle = 0; cycle < SETTLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs("after reset");
    end
    check_flops("after_reset");
    list_plain("after reset");
    // One ID read: accepted at the next edge, answered one cycle later.
    @(negedge clk);
    wb_cyc_i = 1'b1;
    wb_stb_i = 1'b1;
    wb_adr_i = ID_ADDR[ADR_W-1:0];
    @(negedge clk);
    wb_stb_i = 1'b0;
    if (wb_ack_o !== 1'b1 || wb_dat_o !== ID_VALUE) begin
      $display("TEST FAILED ID read: ack %b data %h", wb_ack_o, wb_dat_o);
      errors = errors + 1;
    end
    @(negedge clk);
    wb_cyc_i = 1'b0;
    check_outputs("after the read");
    check_flops("after_read");
    if (errors == 0) $display("TEST PASSED gate_reset");
    else $display("TEST FAILED %0d findings", errors);
    $finish;
  end

endmodule
