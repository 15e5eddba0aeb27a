// Shared environment of the puf_health block benches: the monitor, the
// Wishbone master, the cycle-model scoreboard, the clock and edge index, the
// failure report with its watchdog, and the stimulus generator seeded from
// +seed. The bench drives reset, the response stream and the event port.
`timescale 1ns / 1ps
module tb_health_env
  import tb_top_pkg::*;
#(
    parameter string  DefaultTest     = "",
    parameter longint WatchdogDefault = 3_000_000
) (
    input  logic          rst_ni,
    input  logic          resp_valid_i,
    input  logic          resp_ready_i,
    input  logic   [31:0] resp_data_i,
    input  logic          resp_last_i,
    input  logic          evt_valid_i,
    input  logic          evt_reliable_i,
    input  logic          evt_stage2_i,
    output logic          clk_o,
    output longint        cycle_o,
    output logic          irq_o,
    output logic          alarm_o,
    output logic          healthy_o
);

  logic          clk = 1'b0;
  longint        cycle_q = 0;

  logic          wb_cyc;
  logic          wb_stb;
  logic          wb_we;
  logic   [11:0] wb_adr;
  logic   [31:0] wb_dat_m2s;
  logic   [ 3:0] wb_sel;
  logic   [31:0] wb_dat_s2m;
  logic          wb_ack;
  logic          wb_err;
  logic          wb_stall;

  assign clk_o   = clk;
  assign cycle_o = cycle_q;

  puf_health u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .wb_cyc_i      (wb_cyc),
      .wb_stb_i      (wb_stb),
      .wb_we_i       (wb_we),
      .wb_adr_i      (wb_adr[7:0]),
      .wb_dat_i      (wb_dat_m2s),
      .wb_sel_i      (wb_sel),
      .wb_dat_o      (wb_dat_s2m),
      .wb_ack_o      (wb_ack),
      .wb_err_o      (wb_err),
      .wb_stall_o    (wb_stall),
      .irq_o         (irq_o),
      .resp_valid_i  (resp_valid_i),
      .resp_ready_i  (resp_ready_i),
      .resp_data_i   (resp_data_i),
      .resp_last_i   (resp_last_i),
      .evt_valid_i   (evt_valid_i),
      .evt_reliable_i(evt_reliable_i),
      .evt_stage2_i  (evt_stage2_i),
      .alarm_o       (alarm_o),
      .healthy_o     (healthy_o)
  );

  tb_wb_master u_wb (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .cycle_i   (cycle_q),
      .wb_cyc_o  (wb_cyc),
      .wb_stb_o  (wb_stb),
      .wb_we_o   (wb_we),
      .wb_adr_o  (wb_adr),
      .wb_dat_o  (wb_dat_m2s),
      .wb_sel_o  (wb_sel),
      .wb_dat_i  (wb_dat_s2m),
      .wb_ack_i  (wb_ack),
      .wb_err_i  (wb_err),
      .wb_stall_i(wb_stall)
  );

  tb_health_check u_check (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .cycle_i       (cycle_q),
      .wb_cyc_i      (wb_cyc),
      .wb_stb_i      (wb_stb),
      .wb_we_i       (wb_we),
      .wb_adr_i      (wb_adr[7:0]),
      .wb_dat_i      (wb_dat_m2s),
      .wb_sel_i      (wb_sel),
      .wb_dat_o      (wb_dat_s2m),
      .wb_ack_o      (wb_ack),
      .wb_err_o      (wb_err),
      .wb_stall_o    (wb_stall),
      .irq_o         (irq_o),
      .resp_valid_i  (resp_valid_i),
      .resp_ready_i  (resp_ready_i),
      .resp_data_i   (resp_data_i),
      .resp_last_i   (resp_last_i),
      .evt_valid_i   (evt_valid_i),
      .evt_reliable_i(evt_reliable_i),
      .evt_stage2_i  (evt_stage2_i),
      .alarm_o       (alarm_o),
      .healthy_o     (healthy_o)
  );

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  // Edge index: read at a rising edge it is the number of that edge; read
  // just after the edge it is one more.
  always @(posedge clk) cycle_q <= cycle_q + 1;

  // ---------------------------------------------------------------------------
  // Failure reporting, watchdog, PRNG
  // ---------------------------------------------------------------------------

  longint watchdog_cycles = WatchdogDefault;
  string test_name = DefaultTest;
  longint unsigned stim_rng = 64'd1;
  int unsigned seed = 1;

  function automatic void fail(string msg);
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, msg, cycle_q);
    $fatal(1, "test failed");
  endfunction

  always @(posedge clk) begin
    if (cycle_q > watchdog_cycles) fail("watchdog: simulation ran too long");
  end

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((rand64() >> 8) % longint'(limit));
  endfunction

  function automatic bit [31:0] rand32();
    return 32'(rand64() >> 16);
  endfunction

  // Reads +test, +seed and +watchdog and seeds the stimulus and the bus
  // gaps; the bench calls it first in its main process.
  function automatic void setup();
    if (!$value$plusargs("test=%s", test_name)) test_name = DefaultTest;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", watchdog_cycles)) begin
    end
    stim_rng = 64'(seed) * 64'h2545_F491_4F6C_DD1D + 64'd17;
    u_wb.gap_rng = stim_rng ^ 64'h1234;
    u_wb.gap_max = (seed % 2 == 1) ? 3 : 0;
  endfunction

endmodule
