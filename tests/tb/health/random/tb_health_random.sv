// Short random bench of puf_health (online monitor specification): small
// windows and limits so that every test completes windows and fails, random
// words, groups (repeated ones too) and events under back-pressure, host
// reads of every register, clears, enable changes, ERR cases and a reset, all
// compared every cycle with the cycle model. +seed=N, +cycles=N.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_health_random
  import tb_health_pkg::*;
;

  // Register map, section 9.2.
  localparam bit [7:0] AdrCtrl = 8'h04;
  localparam bit [7:0] AdrAlarm = 8'h0C;
  localparam bit [7:0] AdrIrqEnable = 8'h10;
  localparam bit [7:0] AdrRepCutoff = 8'h14;
  localparam bit [7:0] AdrPropCfg = 8'h18;
  localparam bit [7:0] AdrPropLow = 8'h1C;
  localparam bit [7:0] AdrPropHigh = 8'h20;
  localparam bit [7:0] AdrStuckCfg = 8'h24;
  localparam bit [7:0] AdrScreenCfg = 8'h28;
  localparam bit [7:0] AdrScreenLow = 8'h2C;
  localparam bit [7:0] AdrScreenHigh = 8'h30;
  localparam bit [7:0] AdrLastMapped = 8'h68;
  localparam int unsigned SetupWrites = 10;
  // Configuration writes while every test is disabled: a short cutoff,
  // windows of 512 bits and 16 events with narrow limits, K = 2.
  localparam bit [7:0] SetupAdr[SetupWrites] = '{
      AdrRepCutoff,
      AdrPropCfg,
      AdrPropLow,
      AdrPropHigh,
      AdrStuckCfg,
      AdrScreenCfg,
      AdrScreenLow,
      AdrScreenHigh,
      AdrIrqEnable,
      AdrCtrl
  };
  localparam bit [31:0] SetupData[SetupWrites] = '{
      32'd9,
      32'd9,
      32'd236,
      32'd276,
      32'd2,
      32'h0000_0304,
      32'd5,
      32'd11,
      32'hF,
      32'hF
  };
  localparam int unsigned GroupMax = 4;

  logic          clk = 1'b0;
  logic          rst_ni = 1'b0;
  longint        cycle_q = 0;
  logic          wb_cyc = 1'b0;
  logic          wb_stb = 1'b0;
  logic          wb_we = 1'b0;
  logic   [ 7:0] wb_adr = '0;
  logic   [31:0] wb_dat_m2s = '0;
  logic   [ 3:0] wb_sel = 4'hF;
  logic   [31:0] wb_dat_s2m;
  logic          wb_ack;
  logic          wb_err;
  logic          wb_stall;
  logic          irq;
  logic          resp_valid = 1'b0;
  logic          resp_ready = 1'b0;
  logic   [31:0] resp_data = '0;
  logic          resp_last = 1'b0;
  logic          evt_valid = 1'b0;
  logic          evt_reliable = 1'b0;
  logic          evt_stage2 = 1'b0;
  logic          alarm;
  logic          healthy;

  puf_health u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .wb_cyc_i      (wb_cyc),
      .wb_stb_i      (wb_stb),
      .wb_we_i       (wb_we),
      .wb_adr_i      (wb_adr),
      .wb_dat_i      (wb_dat_m2s),
      .wb_sel_i      (wb_sel),
      .wb_dat_o      (wb_dat_s2m),
      .wb_ack_o      (wb_ack),
      .wb_err_o      (wb_err),
      .wb_stall_o    (wb_stall),
      .irq_o         (irq),
      .resp_valid_i  (resp_valid),
      .resp_ready_i  (resp_ready),
      .resp_data_i   (resp_data),
      .resp_last_i   (resp_last),
      .evt_valid_i   (evt_valid),
      .evt_reliable_i(evt_reliable),
      .evt_stage2_i  (evt_stage2),
      .alarm_o       (alarm),
      .healthy_o     (healthy)
  );

  tb_health_check u_check (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .cycle_i       (cycle_q),
      .wb_cyc_i      (wb_cyc),
      .wb_stb_i      (wb_stb),
      .wb_we_i       (wb_we),
      .wb_adr_i      (wb_adr),
      .wb_dat_i      (wb_dat_m2s),
      .wb_sel_i      (wb_sel),
      .wb_dat_o      (wb_dat_s2m),
      .wb_ack_o      (wb_ack),
      .wb_err_o      (wb_err),
      .wb_stall_o    (wb_stall),
      .irq_o         (irq),
      .resp_valid_i  (resp_valid),
      .resp_ready_i  (resp_ready),
      .resp_data_i   (resp_data),
      .resp_last_i   (resp_last),
      .evt_valid_i   (evt_valid),
      .evt_reliable_i(evt_reliable),
      .evt_stage2_i  (evt_stage2),
      .alarm_o       (alarm),
      .healthy_o     (healthy)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 10)
  `TB_WATCHDOG(clk, 1_000_000)

  longint unsigned seed_state = 64'd1;
  longint cycles = 20_000;
  longint reset_cycle;
  int unsigned setup_index = 0;
  // The words of the last group, offered again for the stuck test, and
  // the group under way.
  bit [31:0] group_words[GroupMax];
  int unsigned group_len = 1;
  int unsigned group_pos = 0;
  bit repeat_group = 1'b0;
  int unsigned reads = 0;
  int unsigned writes = 0;

  function automatic int unsigned draw(input int unsigned range);
    seed_state = seed_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(seed_state[62:31] % 64'(range));
  endfunction

  // A word: random, all zeros, all ones or a biased one.
  function automatic bit [31:0] new_word();
    unique case (draw(
        8
    ))
      0: return 32'h0;
      1: return 32'hFFFF_FFFF;
      2: return {16'(draw(65536)) | 16'(draw(65536)), 16'(draw(65536)) | 16'(draw(65536))};
      default: return {16'(draw(65536)), 16'(draw(65536))};
    endcase
  endfunction

  // One host request: the setup writes first, then reads of every register,
  // clears, enable changes, configuration writes (legal, illegal, while
  // enabled) and the ERR cases.
  task automatic host_request();
    wb_cyc = 1'b1;
    wb_stb = 1'b1;
    wb_sel = 4'hF;
    wb_we = 1'b1;
    wb_dat_m2s = 32'(draw(65536)) | (32'(draw(65536)) << 16);
    if (setup_index < SetupWrites) begin
      wb_adr = SetupAdr[setup_index];
      wb_dat_m2s = SetupData[setup_index];
      setup_index++;
    end else begin
      unique case (draw(
          16
      ))
        0, 1, 2, 3, 4, 5, 6: begin
          wb_we  = 1'b0;
          wb_adr = 8'(4 * draw(32));
        end
        7, 8: begin
          wb_adr = AdrAlarm;
          wb_dat_m2s = 32'(draw(16));
        end
        9: begin
          wb_adr = AdrCtrl;
          wb_dat_m2s = (draw(4) == 0) ? 32'(draw(16)) | 32'(draw(2) << 8) : 32'hF;
        end
        10: begin
          wb_adr = AdrIrqEnable;
          wb_dat_m2s = 32'(draw(16));
        end
        11, 12: begin
          // A configuration register, often while its test is enabled (ERR).
          wb_adr = 8'(AdrRepCutoff + 8'(4 * draw(8)));
          if (draw(2) == 0) wb_dat_m2s = 32'(draw(20));
          if (wb_adr == AdrScreenCfg) wb_dat_m2s = {22'd0, 2'(draw(4)), 3'd0, 5'(draw(20))};
        end
        13: begin
          wb_adr = AdrCtrl;
          wb_dat_m2s = 32'h0;
        end
        14: begin
          wb_adr = 8'(4 * draw(64));
          wb_sel = 4'(draw(16));
        end
        default: begin
          wb_we  = draw(2) == 0;
          wb_adr = 8'(AdrLastMapped + 8'(4 * (1 + draw(37))));
        end
      endcase
    end
    if (wb_we) writes++;
    else reads++;
  endtask

  // Stimulus, driven at the falling edge: a host request in a third of the
  // cycles, a word offered in most, ready low in some, an event in half.
  always @(negedge clk) begin
    if (cycle_q == reset_cycle) begin
      rst_ni = 1'b0;
      setup_index = 0;
    end else if (cycle_q == reset_cycle + 3 || cycle_q == 3) begin
      rst_ni = 1'b1;
    end
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    if (rst_ni && (setup_index < SetupWrites || draw(3) == 0)) host_request();
    if (resp_valid && resp_ready) begin
      group_pos++;
      if (group_pos == group_len) begin
        // The next group repeats this one (same words, same length) or is new.
        group_pos = 0;
        repeat_group = draw(3) == 0;
        if (!repeat_group) group_len = 1 + draw(GroupMax);
      end
    end
    resp_valid = draw(8) != 0;
    resp_ready = draw(6) != 0;
    if (!repeat_group) group_words[group_pos] = new_word();
    resp_data = group_words[group_pos];
    resp_last = group_pos == group_len - 1;
    evt_valid = draw(2) == 0;
    evt_reliable = draw(3) != 0;
    evt_stage2 = draw(2) == 0;
  end

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) seed_state = 64'(seed);
    void'($value$plusargs("cycles=%d", cycles));
    reset_cycle = cycles / 2;
    for (int i = 0; i < GroupMax; i++) group_words[i] = '0;
    wait (cycle_q == cycles);
    @(negedge clk);
    for (int t = 0; t < 4; t++) begin
      $display("test %0d: %0d fail pulses, %0d window pulses", t, u_check.model_fails(t),
               u_check.model_windows(t));
      if (u_check.model_windows(t) == 0) fail($sformatf("test %0d never completed a window", t));
      if (u_check.model_fails(t) == 0) fail($sformatf("test %0d never failed", t));
    end
    $display("%0d cycles compared with the model, %0d reads, %0d writes, %0d alarm rises",
             u_check.checked_cycles, reads, writes, u_check.alarm_rises);
    `TB_FINISH
  end

endmodule
