// Unit bench of puf_selftest_mux: each macro input is the owner's source
// (puf_selftest specification, section 4.1), exhaustively over the one-bit
// inputs and on random challenges, the select toggling between them.
`timescale 1ns / 1ps
module tb_st_mux #(
    parameter int unsigned N_STAGES = 64
);
  `include "tb_common.svh"

  logic                  clk = 1'b0;
  logic                  rst_ni = 1'b0;
  longint                cycle_q = 0;
  logic                  owner;
  logic   [N_STAGES-1:0] ctrl_challenge;
  logic                  ctrl_delay_sel;
  logic                  ctrl_launch;
  logic   [N_STAGES-1:0] st_challenge;
  logic                  st_delay_sel;
  logic                  st_launch;
  logic   [N_STAGES-1:0] puf_challenge;
  logic                  puf_delay_sel;
  logic                  puf_launch;

  // The specification's unit interfaces give every unit clk_i and rst_ni;
  // this combinational unit has neither (reported).
  puf_selftest_mux #(
      .N_STAGES(N_STAGES)
  ) u_dut (
      .seq_mux_owner_i    (owner),
      .ctrl_challenge_i   (ctrl_challenge),
      .ctrl_delay_sel_i   (ctrl_delay_sel),
      .ctrl_launch_i      (ctrl_launch),
      .seq_mux_challenge_i(st_challenge),
      .seq_mux_delay_sel_i(st_delay_sel),
      .eval_mux_launch_i  (st_launch),
      .puf_challenge_o    (puf_challenge),
      .puf_delay_sel_o    (puf_delay_sel),
      .puf_launch_o       (puf_launch)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 10)
  `TB_WATCHDOG(clk, 200_000)

  longint unsigned rng = 64'd1;
  int unsigned checks = 0;

  function automatic longint unsigned rand64();
    rng = rng + 64'h9E37_79B9_7F4A_7C15;
    return (rng ^ (rng >> 29)) * 64'hBF58_476D_1CE4_E5B9;
  endfunction

  // The AND-OR of section 4.1, written out bit by bit.
  task automatic check_now(input string what);
    #0.1;
    for (int b = 0; b < int'(N_STAGES); b++) begin
      if (puf_challenge[b] !== ((ctrl_challenge[b] & ~owner) | (st_challenge[b] & owner))) begin
        fail($sformatf("%s: challenge bit %0d", what, b));
        break;
      end
    end
    if (puf_delay_sel !== ((ctrl_delay_sel & ~owner) | (st_delay_sel & owner))) begin
      fail({what, ": delay select"});
    end
    if (puf_launch !== ((ctrl_launch & ~owner) | (st_launch & owner))) fail({what, ": launch"});
    checks++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'(seed);
    owner = 1'b0;
    ctrl_challenge = '0;
    ctrl_delay_sel = 1'b0;
    ctrl_launch = 1'b0;
    st_challenge = '0;
    st_delay_sel = 1'b0;
    st_launch = 1'b0;
    // Purely combinational: the outputs follow even in reset.
    check_now("in reset");
    repeat (2) @(posedge clk);
    rst_ni <= 1'b1;
    // Every combination of the one-bit inputs, challenges at all-zero,
    // all-one and opposite patterns.
    for (int combo = 0; combo < 32 * 4; combo++) begin
      @(negedge clk);
      {owner, ctrl_delay_sel, ctrl_launch, st_delay_sel, st_launch} = 5'(combo);
      case (combo / 32)
        0: begin
          ctrl_challenge = '0;
          st_challenge   = '1;
        end
        1: begin
          ctrl_challenge = '1;
          st_challenge   = '0;
        end
        2: begin
          ctrl_challenge = {(N_STAGES / 2) {2'b01}};
          st_challenge   = {(N_STAGES / 2) {2'b10}};
        end
        default: begin
          ctrl_challenge = '1;
          st_challenge   = '1;
        end
      endcase
      check_now($sformatf("combination %0d", combo));
    end
    // Random inputs, the select flipping at random.
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      ctrl_challenge = N_STAGES'({rand64(), rand64()});
      st_challenge = N_STAGES'({rand64(), rand64()});
      {ctrl_delay_sel, ctrl_launch, st_delay_sel, st_launch} = 4'(rand64() >> 7);
      if (rand64() % 4 == 0) owner = ~owner;
      check_now($sformatf("random %0d", i));
    end
    // Reset in operation changes nothing in a combinational unit.
    rst_ni = 1'b0;
    check_now("reset in operation");
    $display("%0d checks", checks);
    `TB_FINISH
  end

endmodule
