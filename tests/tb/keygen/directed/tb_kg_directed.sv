// Short directed bench of puf_keygen (key generator specification): one
// enrollment and reconstructions with chosen bit errors, then every error code,
// the key port and the Wishbone ERR cases, each compared with the C model.
// Kept small so that it builds fast; +test=flow or +test=errors, +seed=N.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_kg_directed
  import tb_kg_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) ();

  localparam int unsigned RespWords = 8 * REP_LEN;
  localparam int unsigned HelperWords = RespWords + 3;
  localparam int unsigned RngWords = 6;
  // Register map, section 12.2.
  localparam bit [11:0] AdrId = 12'h000;
  localparam bit [11:0] AdrParam = 12'h004;
  localparam bit [11:0] AdrCtrl = 12'h010;
  localparam bit [11:0] AdrStatus = 12'h014;
  localparam bit [11:0] AdrIrqStatus = 12'h018;
  localparam bit [11:0] AdrIrqEnable = 12'h01C;
  localparam bit [11:0] AdrKeyId = 12'h020;
  localparam bit [11:0] AdrRespTimeout = 12'h024;
  localparam bit [11:0] AdrRngTimeout = 12'h028;
  localparam bit [11:0] AdrCorrections = 12'h02C;
  localparam bit [11:0] AdrHelper = 12'h400;
  localparam bit [31:0] IdValue = 32'h4B47_0100;
  localparam bit [31:0] CtrlEnroll = 32'h1;
  localparam bit [31:0] CtrlReconstruct = 32'h2;
  localparam bit [31:0] CtrlAbort = 32'h4;
  localparam bit [31:0] CtrlKeyClear = 32'h8;
  localparam bit [31:0] TimeoutReset = 32'h0010_0000;
  // Error codes (section 11) and phases (section 12.2).
  localparam int ErrNone = 0;
  localparam int ErrHeader = 1;
  localparam int ErrDecode = 2;
  localparam int ErrCheck = 3;
  localparam int ErrRespTimeout = 4;
  localparam int ErrRngTimeout = 5;
  localparam int ErrHealth = 6;
  localparam int ErrAborted = 7;
  localparam int ErrFraming = 8;
  localparam int PhResp = 4;
  localparam int CmdEnroll = 0;
  localparam int CmdReconstruct = 1;

  logic           clk = 1'b0;
  logic           rst_ni = 1'b0;
  longint         cycle_q = 0;
  logic           wb_cyc = 1'b0;
  logic           wb_stb = 1'b0;
  logic           wb_we = 1'b0;
  logic   [ 11:0] wb_adr = '0;
  logic   [ 31:0] wb_dat_m2s = '0;
  logic   [  3:0] wb_sel = 4'hF;
  logic   [ 31:0] wb_dat_s2m;
  logic           wb_ack;
  logic           wb_err;
  logic           wb_stall;
  logic           irq;
  logic           resp_valid = 1'b0;
  logic           resp_ready;
  logic   [ 31:0] resp_data = '0;
  logic           resp_last = 1'b0;
  logic           rng_valid = 1'b0;
  logic           rng_ready;
  logic   [ 31:0] rng_data = '0;
  logic           alarm = 1'b0;
  logic           key_valid;
  logic   [255:0] key;
  logic           key_ack = 1'b0;

  puf_keygen #(
      .REP_LEN(REP_LEN)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .wb_cyc_i    (wb_cyc),
      .wb_stb_i    (wb_stb),
      .wb_we_i     (wb_we),
      .wb_adr_i    (wb_adr),
      .wb_dat_i    (wb_dat_m2s),
      .wb_sel_i    (wb_sel),
      .wb_dat_o    (wb_dat_s2m),
      .wb_ack_o    (wb_ack),
      .wb_err_o    (wb_err),
      .wb_stall_o  (wb_stall),
      .irq_o       (irq),
      .resp_valid_i(resp_valid),
      .resp_ready_o(resp_ready),
      .resp_data_i (resp_data),
      .resp_last_i (resp_last),
      .rng_valid_i (rng_valid),
      .rng_ready_o (rng_ready),
      .rng_data_i  (rng_data),
      .alarm_i     (alarm),
      .key_valid_o (key_valid),
      .key_o       (key),
      .key_ack_i   (key_ack)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 10)
  `TB_WATCHDOG(clk, 200_000)

  // ---- streams: words offered from queues, one per cycle ----------------
  bit [31:0] rng_q[$];
  bit [31:0] resp_q[$];
  bit resp_last_q[$];
  int unsigned rng_taken = 0;
  int unsigned resp_taken = 0;

  always @(posedge clk) begin
    if (rng_valid && rng_ready) begin
      void'(rng_q.pop_front());
      rng_taken++;
    end
    if (resp_valid && resp_ready) begin
      void'(resp_q.pop_front());
      void'(resp_last_q.pop_front());
      resp_taken++;
    end
  end

  always @(negedge clk) begin
    rng_valid  = rng_q.size() != 0;
    rng_data   = rng_q.size() != 0 ? rng_q[0] : '0;
    resp_valid = resp_q.size() != 0;
    resp_data  = resp_q.size() != 0 ? resp_q[0] : '0;
    resp_last  = resp_q.size() != 0 ? resp_last_q[0] : 1'b0;
  end

  // ---- key port: acknowledged a few cycles after each release ------------
  // Section 14: key_o never changes at an edge at which a consumer may take
  // it, and is 0 while key_valid_o is low but in the cycle after a KEY_CLEAR
  // or start write accepted while a key was valid and not acknowledged, where
  // it still holds that key.
  bit [255:0] released_key = '0;
  int unsigned releases = 0;
  bit ack_enable = 1'b1;
  bit key_valid_q = 1'b0;
  bit [255:0] key_q = '0;
  bit ack_sampled = 1'b0;  // the acknowledge driven now meets a valid key
  bit revoke_accept_q = 1'b0;  // a KEY_CLEAR or start write accepted in the last cycle

  always @(posedge clk) begin
    revoke_accept_q <= wb_cyc && wb_stb && !wb_stall && wb_we && wb_adr == AdrCtrl &&
        (wb_dat_m2s & (CtrlKeyClear | CtrlEnroll | CtrlReconstruct)) != 0;
  end

  always @(negedge clk) begin
    bit revoked;
    // The write's ACK (not ERR) in the cycle after its acceptance.
    revoked = revoke_accept_q && wb_ack;
    if (rst_ni) begin
      if ($isunknown({key_valid, irq, resp_ready, rng_ready})) fail("control output unknown");
      if (key_valid_q && !ack_sampled && key !== key_q) begin
        fail("key_o changed at an edge at which a consumer may take it");
      end
      if (revoked && key_valid) fail("key_valid_o high after KEY_CLEAR or a start");
      if (!key_valid && key !== '0 && !(revoked && key_valid_q && !ack_sampled)) begin
        fail("key_o not 0 while key_valid_o is low");
      end
      if (key_valid && !key_valid_q) begin
        releases++;
        released_key = key;
      end
      if (key_valid && ack_sampled) fail("key still valid after an acknowledge");
    end
    key_valid_q = key_valid;
    key_q = key;
    key_ack = ack_enable && key_valid && !key_ack;
    ack_sampled = key_ack && key_valid;
  end

  // ---- host ------------------------------------------------------------
  task automatic bus(input bit we, input bit [11:0] adr, input bit [31:0] data, input bit [3:0] sel,
                     output bit [31:0] rdata, output bit err);
    @(negedge clk);
    wb_cyc = 1'b1;
    wb_stb = 1'b1;
    wb_we = we;
    wb_adr = adr;
    wb_dat_m2s = data;
    wb_sel = sel;
    @(posedge clk);
    while (wb_stall) @(posedge clk);
    @(negedge clk);
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    if (wb_ack === wb_err) fail($sformatf("not one ACK or ERR for %h", adr));
    rdata = wb_dat_s2m;
    err   = wb_err;
  endtask

  task automatic wr(input bit [11:0] adr, input bit [31:0] data);
    bit [31:0] unused;
    bit err;
    bus(1'b1, adr, data, 4'hF, unused, err);
    if (err) fail($sformatf("ERR on write %h to %h", data, adr));
  endtask

  task automatic expect_rd(input bit [11:0] adr, input bit [31:0] expected, input string what);
    bit [31:0] data;
    bit err;
    bus(1'b0, adr, 32'h0, 4'hF, data, err);
    if (err || data !== expected) begin
      fail($sformatf("%s: read %h (err %0d) from %h, expected %h", what, data, err, adr, expected));
    end
  endtask

  task automatic expect_rd_masked(input bit [11:0] adr, input bit [31:0] expected,
                                  input bit [31:0] mask, input string what);
    bit [31:0] data;
    bit err;
    bus(1'b0, adr, 32'h0, 4'hF, data, err);
    if (err || (data & mask) !== (expected & mask)) begin
      fail($sformatf("%s: read %h (err %0d) from %h, expected %h", what, data, err, adr, expected));
    end
  endtask

  task automatic expect_err(input bit we, input bit [11:0] adr, input bit [31:0] data,
                            input bit [3:0] sel, input string what);
    bit [31:0] unused;
    bit err;
    bus(we, adr, data, sel, unused, err);
    if (!err) fail($sformatf("%s: no ERR at %h", what, adr));
  endtask

  // ---- commands ----------------------------------------------------------
  chandle model;
  longint unsigned seed_state = 64'd1;
  bit [31:0] enrolled_w[$];

  function automatic bit [31:0] next_word();
    seed_state = seed_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return seed_state[63:32];
  endfunction

  // Offers the words to the design and the model; lasts: the command's last
  // word carries resp_last_i unless last_ok is 0.
  task automatic offer(input int cmd, input bit [31:0] resp[$], input bit last_ok);
    if (cmd == CmdEnroll) begin
      for (int i = 0; i < RngWords; i++) begin
        rng_q.push_back(next_word());
        kg_dpi_push_rng(model, int'(rng_q[$]));
      end
    end
    foreach (resp[i]) begin
      resp_q.push_back(resp[i]);
      resp_last_q.push_back(i == RespWords - 1 ? last_ok : 1'b0);
      kg_dpi_push_resp_last(model, int'(resp[i]), int'(resp_last_q[$]));
    end
  endtask

  // Runs the model on the offered words, waits for the design's end (the
  // interrupt) and compares STATUS, CORRECTIONS, IRQ_STATUS, the words taken,
  // the key port and the helper buffer. expected_err < 0: whatever the model
  // gives (beyond t errors it may be DECODE or, rarely, CHECK).
  task automatic finish(input int cmd, input int expected_err, input string what);
    int model_err;
    bit [255:0] model_key;
    int unsigned releases_before;
    releases_before = releases;
    model_err = kg_dpi_run(model, cmd);
    if (expected_err >= 0 && model_err != expected_err) begin
      fail($sformatf("%s: model ends with %0d", what, model_err));
    end
    while (!irq) @(posedge clk);
    @(negedge clk);
    alarm = 1'b0;
    // KEY_VALID (bit 1) follows the bench's acknowledge; the key port is
    // checked below.
    expect_rd_masked(AdrStatus, 32'(kg_dpi_status(model)), ~32'h2, {what, ": STATUS"});
    expect_rd(AdrCorrections, 32'(kg_dpi_corrections(model)), {what, ": CORRECTIONS"});
    expect_rd(AdrIrqStatus, {30'd0, kg_dpi_irq_error(model) != 0, kg_dpi_irq_done(model) != 0}, {
              what, ": IRQ_STATUS"});
    wr(AdrIrqStatus, 32'h3);
    repeat (4) @(posedge clk);
    if (irq) fail({what, ": irq_o high after the clear"});
    if (rng_taken != kg_dpi_rng_taken(model) || resp_taken != kg_dpi_resp_taken(model)) begin
      fail($sformatf(
           "%s: took %0d rng and %0d response words, model %0d and %0d",
           what,
           rng_taken,
           resp_taken,
           kg_dpi_rng_taken(
               model
           ),
           kg_dpi_resp_taken(
               model
           )
           ));
    end
    if (kg_dpi_key_valid(model) != 0) begin
      kg_dpi_key(model, model_key);
      if (releases != releases_before + 1 || released_key !== model_key) begin
        fail($sformatf(
             "%s: key %h (%0d releases), model %h",
             what,
             released_key,
             releases - releases_before,
             model_key
             ));
      end
      kg_dpi_key_clear(model);
    end else if (releases != releases_before) begin
      fail({what, ": a key was released"});
    end
    for (int i = 0; i < HelperWords; i++) begin
      expect_rd(AdrHelper + 12'(4 * i), 32'(kg_dpi_read_helper(model, i)), {what, ": HELPER"});
    end
    rng_q.delete();
    resp_q.delete();
    resp_last_q.delete();
    rng_taken  = 0;
    resp_taken = 0;
    $display("%s: error code %0d as the model", what, model_err);
  endtask

  task automatic start(input int cmd);
    wr(AdrCtrl, cmd == CmdEnroll ? CtrlEnroll : CtrlReconstruct);
  endtask

  task automatic enroll(input string what);
    enrolled_w.delete();
    for (int i = 0; i < RespWords; i++) enrolled_w.push_back(next_word());
    offer(CmdEnroll, enrolled_w, 1'b1);
    start(CmdEnroll);
    finish(CmdEnroll, ErrNone, what);
  endtask

  // A reconstruction from w with flips[i] bits flipped in repetition
  // group i (groups of REP_LEN bits from bit 0 of w).
  task automatic reconstruct(input int unsigned flips[$], input int expected_err,
                             input string what);
    bit [31:0] noisy[$];
    noisy = enrolled_w;
    foreach (flips[g]) begin
      for (int b = 0; b < int'(flips[g]); b++) begin
        int unsigned bit_index;
        bit_index = g * REP_LEN + b;
        noisy[bit_index/32][bit_index%32] ^= 1'b1;
      end
    end
    offer(CmdReconstruct, noisy, 1'b1);
    start(CmdReconstruct);
    finish(CmdReconstruct, expected_err, what);
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic setup();
    do_reset();
    expect_rd(AdrId, IdValue, "ID");
    expect_rd(AdrParam, {8'd0, 8'd1, 8'(HelperWords), 8'(REP_LEN)}, "PARAM");
    expect_rd(AdrStatus, 32'h0, "STATUS after reset");
    // Reset values and read-back of the RW registers.
    expect_rd(AdrIrqStatus, 32'h0, "IRQ_STATUS after reset");
    expect_rd(AdrIrqEnable, 32'h0, "IRQ_ENABLE after reset");
    expect_rd(AdrKeyId, 32'h0, "KEY_ID after reset");
    expect_rd(AdrRespTimeout, TimeoutReset, "RESP_TIMEOUT after reset");
    expect_rd(AdrRngTimeout, TimeoutReset, "RNG_TIMEOUT after reset");
    expect_rd(AdrCorrections, 32'h0, "CORRECTIONS after reset");
    expect_rd(AdrCtrl, 32'h0, "CTRL reads 0");
    wr(AdrIrqEnable, 32'h2);
    expect_rd(AdrIrqEnable, 32'h2, "IRQ_ENABLE");
    wr(AdrRespTimeout, 32'h1234_5678);
    expect_rd(AdrRespTimeout, 32'h1234_5678, "RESP_TIMEOUT");
    wr(AdrRngTimeout, 32'h0765_4321);
    expect_rd(AdrRngTimeout, 32'h0765_4321, "RNG_TIMEOUT");
    wr(AdrRespTimeout, TimeoutReset);
    wr(AdrRngTimeout, TimeoutReset);
    wr(AdrIrqEnable, 32'h3);
    wr(AdrKeyId, 32'h00A5_5A01);
    expect_rd(AdrKeyId, 32'h00A5_5A01, "KEY_ID");
    kg_dpi_set_key_id(model, 32'h00A5_5A01);
  endtask

  // ---- tests -------------------------------------------------------------
  // Enrollment, then reconstructions with inner errors only, with outer
  // errors (groups outvoted), with another KEY_ID, and KEY_CLEAR.
  task automatic test_flow();
    int unsigned flips[$];
    int unsigned majority;
    majority = (REP_LEN + 1) / 2;
    setup();
    enroll("enroll");
    reconstruct(flips, ErrNone, "reconstruct, no error");
    for (int g = 0; g < 255; g += 17) begin
      while (flips.size() < g) flips.push_back(0);
      flips.push_back(REP_LEN > 1 ? majority - 1 : 0);
    end
    reconstruct(flips, ErrNone, "reconstruct, inner errors");
    flips.delete();
    for (int g = 0; g < 8; g++) begin
      while (flips.size() < 31 * g + 3) flips.push_back(0);
      flips.push_back(majority);
    end
    reconstruct(flips, ErrNone, "reconstruct, eight outer errors");
    wr(AdrKeyId, 32'h0012_3456);
    kg_dpi_set_key_id(model, 32'h0012_3456);
    flips.delete();
    ack_enable = 1'b0;
    reconstruct(flips, ErrNone, "reconstruct, another KEY_ID");
    if (!key_valid) fail("key not held without an acknowledge");
    wr(AdrCtrl, CtrlKeyClear);
    @(posedge clk);
    @(negedge clk);
    if (key_valid || key !== '0) fail("key not cleared by KEY_CLEAR");
    ack_enable = 1'b1;
  endtask

  // Every error code, and the ERR cases of section 12.3 while busy.
  task automatic test_errors();
    int unsigned flips[$];
    bit [31:0] some[$];
    setup();
    enroll("enroll");
    // FRAMING: the last response word without its last flag.
    offer(CmdReconstruct, enrolled_w, 1'b0);
    start(CmdReconstruct);
    finish(CmdReconstruct, ErrFraming, "reconstruct without last flag");
    // DECODE: nine outer errors.
    for (int g = 0; g < 9; g++) begin
      while (flips.size() < 27 * g + 1) flips.push_back(0);
      flips.push_back((REP_LEN + 1) / 2);
    end
    reconstruct(flips, -1, "reconstruct, nine outer errors");
    // CHECK: a changed check word.
    wr(AdrHelper + 12'(4 * (RespWords + 2)), 32'(kg_dpi_read_helper(model, RespWords + 2)) ^ 32'h1);
    kg_dpi_write_helper(model, RespWords + 2, kg_dpi_read_helper(model, RespWords + 2) ^ 1);
    flips.delete();
    reconstruct(flips, ErrCheck, "reconstruct, changed check word");
    // HEADER: a changed header.
    wr(AdrHelper, 32'(kg_dpi_read_helper(model, 0)) ^ 32'h100);
    kg_dpi_write_helper(model, 0, kg_dpi_read_helper(model, 0) ^ 32'h100);
    reconstruct(flips, ErrHeader, "reconstruct, changed header");
    // RESP_TIMEOUT: half the words, then nothing.
    for (int i = 0; i < RespWords / 2; i++) some.push_back(next_word());
    wr(AdrRespTimeout, 32'd40);
    offer(CmdEnroll, some, 1'b1);
    start(CmdEnroll);
    // While busy: helper access, KEY_ID and start writes answer ERR.
    expect_err(1'b0, AdrHelper, 32'h0, 4'hF, "helper read while busy");
    expect_err(1'b1, AdrHelper, 32'h0, 4'hF, "helper write while busy");
    expect_err(1'b1, AdrKeyId, 32'h0, 4'hF, "KEY_ID write while busy");
    expect_err(1'b1, AdrCtrl, CtrlEnroll, 4'hF, "start while busy");
    finish(CmdEnroll, ErrRespTimeout, "enroll, response timeout");
    // RNG_TIMEOUT: no rng word at all.
    wr(AdrRngTimeout, 32'd30);
    start(CmdEnroll);
    finish(CmdEnroll, ErrRngTimeout, "enroll, rng timeout");
    wr(AdrRngTimeout, 32'd0);
    wr(AdrRespTimeout, 32'd0);
    // HEALTH and ABORTED in RESP after a few words.
    for (int code = ErrHealth; code <= ErrAborted; code++) begin
      offer(CmdEnroll, some, 1'b1);
      kg_dpi_set_event(model, code, PhResp, RespWords / 2);
      start(CmdEnroll);
      while (resp_taken < RespWords / 2) @(posedge clk);
      repeat (5) @(posedge clk);
      // Inputs change at the falling edge, away from the sampling edge.
      @(negedge clk);
      if (code == ErrHealth) alarm = 1'b1;
      else wr(AdrCtrl, CtrlAbort);
      finish(CmdEnroll, code, code == ErrHealth ? "enroll, alarm" : "enroll, abort");
    end
    // Wishbone ERR cases while idle.
    expect_err(1'b1, AdrCtrl, CtrlEnroll | CtrlReconstruct, 4'hF, "both starts");
    expect_err(1'b1, AdrKeyId, 32'h1, 4'h3, "sub-word write");
    expect_err(1'b1, AdrStatus, 32'h1, 4'hF, "STATUS write");
    expect_err(1'b0, 12'h030, 32'h0, 4'hF, "unmapped read");
    expect_err(1'b0, AdrHelper + 12'(4 * HelperWords), 32'h0, 4'hF, "helper beyond the buffer");
  endtask

  initial begin
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "flow";
    if ($value$plusargs("seed=%d", seed)) seed_state = 64'(seed);
    model = kg_dpi_new(REP_LEN);
    case (test_name)
      "flow":   test_flow();
      "errors": test_errors();
      default:  fail({"unknown test ", test_name});
    endcase
    kg_dpi_free(model);
    `TB_FINISH
  end

endmodule
