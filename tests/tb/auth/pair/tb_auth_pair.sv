// Both roles of puf_auth over two puf_link instances: the head (puf_auth
// ROLE 0 with its key port, rng stream, alarm, self-test, provisioning and
// ID_H inputs driven by the bench, and puf_link ROLE 0) and the arm (puf_link
// ROLE 1 and puf_auth ROLE 1 with a bench processor that answers the key
// request interrupt from a database keyed by ID_H), each on its own clock
// and reset, their wires joined by the wired-AND line model. Every frame on
// the wire is decoded by the bench decoder and each DATA payload compared
// with the message built from the C reference's MACs (tests/model/auth);
// both session keys are compared with the reference's SK. The test is chosen
// by +test=NAME, the stimulus seed by +seed=N.
`timescale 1ns / 1ps
`include "tb_common.svh"

module tb_auth_pair
  import tb_link_pkg::*;
;
  import "DPI-C" function void auth_dpi_mac(
    input int domain,
    input bit [127:0] f1,
    input bit [127:0] f2,
    input bit [63:0] id_h,
    input bit [255:0] key,
    output bit [255:0] mac
  );
  import "DPI-C" function int auth_dpi_lock_ticks(
    input int n,
    input int fail_limit,
    input int lock_base,
    input int lock_shift_max
  );

  localparam int HEAD = 0;
  localparam int ARM = 1;

  // puf_auth registers (authentication specification section 11.2).
  localparam bit [11:0] AuCtrl = 12'h010;
  localparam bit [11:0] AuStatus = 12'h014;
  localparam bit [11:0] AuIrqStatus = 12'h018;
  localparam bit [11:0] AuIrqEnable = 12'h01C;
  localparam bit [11:0] AuConfig = 12'h020;
  localparam bit [11:0] AuMsgTimeout = 12'h024;
  localparam bit [11:0] AuRngTimeout = 12'h028;
  localparam bit [11:0] AuLockCfg = 12'h030;
  localparam bit [11:0] AuLockLeft = 12'h034;
  localparam bit [11:0] AuIdHLo = 12'h038;
  localparam bit [11:0] AuIdHHi = 12'h03C;
  localparam bit [11:0] AuOkCount = 12'h040;
  localparam bit [11:0] AuFailCount = 12'h044;
  localparam bit [11:0] AuConsec = 12'h048;
  localparam bit [11:0] AuLockCount = 12'h04C;
  localparam bit [11:0] AuProvCount = 12'h050;
  localparam bit [11:0] AuKey0 = 12'h080;
  localparam bit [11:0] AuProvK0 = 12'h0A0;
  localparam bit [31:0] CtrlStart = 32'h01;
  localparam bit [31:0] CtrlProvision = 32'h02;
  localparam bit [31:0] CtrlKeyDone = 32'h04;
  localparam bit [31:0] CtrlAbort = 32'h08;

  // Codes (section 9.1).
  localparam int CodeOk = 0;
  localparam int CodeMac = 1;
  localparam int CodeFormat = 2;
  localparam int CodeLink = 3;
  localparam int CodeTimeoutMsg = 4;
  localparam int CodeTimeoutRng = 5;
  localparam int CodeLocked = 8;
  localparam int CodeProvDenied = 11;
  localparam int CodeRefused = 12;
  localparam int CodeAbort = 13;

  // Message types and domains (section 4).
  localparam byte unsigned TChal = 8'h11;
  localparam byte unsigned TResp = 8'h12;
  localparam byte unsigned TConf = 8'h13;
  localparam byte unsigned TResult = 8'h14;
  localparam byte unsigned TProvReq = 8'h21;
  localparam byte unsigned TProvKey = 8'h22;

  localparam int unsigned Preamble = 16;
  localparam int unsigned Turnaround = 4;
  localparam int unsigned AckTimeout = 64;
  localparam int unsigned RetryLimit = 3;
  localparam int unsigned StuckLimit = 16;
  // MSG_TIMEOUT in bit periods of the end's own link: above the longest
  // wait of a session with every retry of its link (section 7.2 step 4: M2's
  // TX_WAIT, four attempts of 507 bits and the ACK timeouts, about 2,300).
  localparam int unsigned MsgTimeoutBits = 3000;

  // ---------------------------------------------------------------- clocks
  logic clk_h = 1'b0;
  logic clk_a = 1'b0;
  realtime half_ns[2] = '{1.25, 1.25};
  int unsigned bc[2] = '{16, 16};  // BIT_CYCLES of each end
  int unsigned filter = 1;
  longint cycle_h = 0;
  longint cycle_a = 0;

  always #(half_ns[0]) clk_h = ~clk_h;
  always #(half_ns[1]) clk_a = ~clk_a;
  always @(posedge clk_h) cycle_h <= cycle_h + 1;
  always @(posedge clk_a) cycle_a <= cycle_a + 1;

  `TB_FAIL_DECL(cycle_h, 20)
  `TB_WATCHDOG(clk_h, 20_000_000)

  logic         rst_n                [2];

  // ---------------------------------------------------------------- nets
  logic         lwb_cyc              [2];
  logic         lwb_stb              [2];
  logic         lwb_we               [2];
  logic [ 11:0] lwb_adr              [2];
  logic [ 31:0] lwb_wdat             [2];
  logic [  3:0] lwb_sel              [2];
  logic [ 31:0] lwb_rdat             [2];
  logic         lwb_ack              [2];
  logic         lwb_err              [2];
  logic         lwb_stall            [2];
  logic         link_irq             [2];
  logic         awb_cyc              [2];
  logic         awb_stb              [2];
  logic         awb_we               [2];
  logic [ 11:0] awb_adr              [2];
  logic [ 31:0] awb_wdat             [2];
  logic [  3:0] awb_sel              [2];
  logic [ 31:0] awb_rdat             [2];
  logic         awb_ack              [2];
  logic         awb_err              [2];
  logic         awb_stall            [2];
  logic         auth_irq             [2];
  logic         link_tx              [2];
  logic         link_oe              [2];
  logic         tx_valid             [2];
  logic         tx_ready             [2];
  logic [  7:0] tx_data              [2];
  logic         tx_last              [2];
  logic         tx_done              [2];
  logic [  3:0] tx_status            [2];
  logic         rx_valid             [2];
  logic         rx_ready             [2];
  logic [  7:0] rx_data              [2];
  logic         rx_last              [2];
  logic         key_valid            [2];
  logic [255:0] key_port             [2];
  logic         key_ack              [2];
  logic         rng_valid            [2];
  logic         rng_ready            [2];
  logic [ 31:0] rng_data             [2];
  logic         sk_valid             [2];
  logic [255:0] sk                   [2];
  logic         sk_ack               [2];
  logic         alarm = 1'b0;
  logic         selftest_fail = 1'b0;
  logic         provision_en = 1'b0;
  logic [ 63:0] id_h_pin;
  logic         line;
  logic         line_driven;
  logic         enc_tx;
  logic         enc_oe;

  // ---------------------------------------------------------------- head
  puf_link #(
      .MAX_PAYLOAD(64),
      .ROLE       (0)
  ) u_link_h (
      .clk_i          (clk_h),
      .rst_ni         (rst_n[HEAD]),
      .wb_cyc_i       (lwb_cyc[HEAD]),
      .wb_stb_i       (lwb_stb[HEAD]),
      .wb_we_i        (lwb_we[HEAD]),
      .wb_adr_i       (lwb_adr[HEAD]),
      .wb_dat_i       (lwb_wdat[HEAD]),
      .wb_sel_i       (lwb_sel[HEAD]),
      .wb_dat_o       (lwb_rdat[HEAD]),
      .wb_ack_o       (lwb_ack[HEAD]),
      .wb_err_o       (lwb_err[HEAD]),
      .wb_stall_o     (lwb_stall[HEAD]),
      .irq_o          (link_irq[HEAD]),
      .link_tx_o      (link_tx[HEAD]),
      .link_oe_o      (link_oe[HEAD]),
      .link_rx_i      (line),
      .cli_tx_valid_i (tx_valid[HEAD]),
      .cli_tx_ready_o (tx_ready[HEAD]),
      .cli_tx_data_i  (tx_data[HEAD]),
      .cli_tx_last_i  (tx_last[HEAD]),
      .cli_tx_done_o  (tx_done[HEAD]),
      .cli_tx_status_o(tx_status[HEAD]),
      .cli_rx_valid_o (rx_valid[HEAD]),
      .cli_rx_ready_i (rx_ready[HEAD]),
      .cli_rx_data_o  (rx_data[HEAD]),
      .cli_rx_last_o  (rx_last[HEAD])
  );

  puf_auth #(
      .ROLE(0)
  ) u_auth_h (
      .clk_i          (clk_h),
      .rst_ni         (rst_n[HEAD]),
      .wb_cyc_i       (awb_cyc[HEAD]),
      .wb_stb_i       (awb_stb[HEAD]),
      .wb_we_i        (awb_we[HEAD]),
      .wb_adr_i       (awb_adr[HEAD]),
      .wb_dat_i       (awb_wdat[HEAD]),
      .wb_sel_i       (awb_sel[HEAD]),
      .wb_dat_o       (awb_rdat[HEAD]),
      .wb_ack_o       (awb_ack[HEAD]),
      .wb_err_o       (awb_err[HEAD]),
      .wb_stall_o     (awb_stall[HEAD]),
      .irq_o          (auth_irq[HEAD]),
      .lnk_tx_valid_o (tx_valid[HEAD]),
      .lnk_tx_ready_i (tx_ready[HEAD]),
      .lnk_tx_data_o  (tx_data[HEAD]),
      .lnk_tx_last_o  (tx_last[HEAD]),
      .lnk_tx_done_i  (tx_done[HEAD]),
      .lnk_tx_status_i(tx_status[HEAD]),
      .lnk_rx_valid_i (rx_valid[HEAD]),
      .lnk_rx_ready_o (rx_ready[HEAD]),
      .lnk_rx_data_i  (rx_data[HEAD]),
      .lnk_rx_last_i  (rx_last[HEAD]),
      .key_valid_i    (key_valid[HEAD]),
      .key_i          (key_port[HEAD]),
      .key_ack_o      (key_ack[HEAD]),
      .rng_valid_i    (rng_valid[HEAD]),
      .rng_ready_o    (rng_ready[HEAD]),
      .rng_data_i     (rng_data[HEAD]),
      .alarm_i        (alarm),
      .selftest_fail_i(selftest_fail),
      .provision_en_i (provision_en),
      .id_h_i         (id_h_pin),
      .sk_valid_o     (sk_valid[HEAD]),
      .sk_o           (sk[HEAD]),
      .sk_ack_i       (sk_ack[HEAD])
  );

  // ---------------------------------------------------------------- arm
  puf_link #(
      .MAX_PAYLOAD(64),
      .ROLE       (1)
  ) u_link_a (
      .clk_i          (clk_a),
      .rst_ni         (rst_n[ARM]),
      .wb_cyc_i       (lwb_cyc[ARM]),
      .wb_stb_i       (lwb_stb[ARM]),
      .wb_we_i        (lwb_we[ARM]),
      .wb_adr_i       (lwb_adr[ARM]),
      .wb_dat_i       (lwb_wdat[ARM]),
      .wb_sel_i       (lwb_sel[ARM]),
      .wb_dat_o       (lwb_rdat[ARM]),
      .wb_ack_o       (lwb_ack[ARM]),
      .wb_err_o       (lwb_err[ARM]),
      .wb_stall_o     (lwb_stall[ARM]),
      .irq_o          (link_irq[ARM]),
      .link_tx_o      (link_tx[ARM]),
      .link_oe_o      (link_oe[ARM]),
      .link_rx_i      (line),
      .cli_tx_valid_i (tx_valid[ARM]),
      .cli_tx_ready_o (tx_ready[ARM]),
      .cli_tx_data_i  (tx_data[ARM]),
      .cli_tx_last_i  (tx_last[ARM]),
      .cli_tx_done_o  (tx_done[ARM]),
      .cli_tx_status_o(tx_status[ARM]),
      .cli_rx_valid_o (rx_valid[ARM]),
      .cli_rx_ready_i (rx_ready[ARM]),
      .cli_rx_data_o  (rx_data[ARM]),
      .cli_rx_last_o  (rx_last[ARM])
  );

  puf_auth #(
      .ROLE(1)
  ) u_auth_a (
      .clk_i          (clk_a),
      .rst_ni         (rst_n[ARM]),
      .wb_cyc_i       (awb_cyc[ARM]),
      .wb_stb_i       (awb_stb[ARM]),
      .wb_we_i        (awb_we[ARM]),
      .wb_adr_i       (awb_adr[ARM]),
      .wb_dat_i       (awb_wdat[ARM]),
      .wb_sel_i       (awb_sel[ARM]),
      .wb_dat_o       (awb_rdat[ARM]),
      .wb_ack_o       (awb_ack[ARM]),
      .wb_err_o       (awb_err[ARM]),
      .wb_stall_o     (awb_stall[ARM]),
      .irq_o          (auth_irq[ARM]),
      .lnk_tx_valid_o (tx_valid[ARM]),
      .lnk_tx_ready_i (tx_ready[ARM]),
      .lnk_tx_data_o  (tx_data[ARM]),
      .lnk_tx_last_o  (tx_last[ARM]),
      .lnk_tx_done_i  (tx_done[ARM]),
      .lnk_tx_status_i(tx_status[ARM]),
      .lnk_rx_valid_i (rx_valid[ARM]),
      .lnk_rx_ready_o (rx_ready[ARM]),
      .lnk_rx_data_i  (rx_data[ARM]),
      .lnk_rx_last_i  (rx_last[ARM]),
      .key_valid_i    (key_valid[ARM]),
      .key_i          (key_port[ARM]),
      .key_ack_o      (key_ack[ARM]),
      .rng_valid_i    (rng_valid[ARM]),
      .rng_ready_o    (rng_ready[ARM]),
      .rng_data_i     (rng_data[ARM]),
      .alarm_i        (1'b0),
      .selftest_fail_i(1'b0),
      .provision_en_i (1'b0),
      .id_h_i         (64'h0),
      .sk_valid_o     (sk_valid[ARM]),
      .sk_o           (sk[ARM]),
      .sk_ack_i       (sk_ack[ARM])
  );

  // ---------------------------------------------------------------- bench
  tb_auth_pair_port #(
      .NAME("head")
  ) u_port_h (
      .clk_i      (clk_h),
      .rst_ni     (rst_n[HEAD]),
      .rng_valid_o(rng_valid[HEAD]),
      .rng_data_o (rng_data[HEAD]),
      .rng_ready_i(rng_ready[HEAD]),
      .key_valid_o(key_valid[HEAD]),
      .key_o      (key_port[HEAD]),
      .key_ack_i  (key_ack[HEAD]),
      .sk_valid_i (sk_valid[HEAD]),
      .sk_i       (sk[HEAD]),
      .sk_ack_o   (sk_ack[HEAD]),
      .tx_valid_i (tx_valid[HEAD]),
      .tx_ready_i (tx_ready[HEAD]),
      .tx_data_i  (tx_data[HEAD]),
      .tx_last_i  (tx_last[HEAD]),
      .tx_done_i  (tx_done[HEAD]),
      .tx_status_i(tx_status[HEAD]),
      .rx_valid_i (rx_valid[HEAD]),
      .rx_ready_i (rx_ready[HEAD]),
      .rx_data_i  (rx_data[HEAD]),
      .rx_last_i  (rx_last[HEAD])
  );

  tb_auth_pair_port #(
      .NAME("arm")
  ) u_port_a (
      .clk_i      (clk_a),
      .rst_ni     (rst_n[ARM]),
      .rng_valid_o(rng_valid[ARM]),
      .rng_data_o (rng_data[ARM]),
      .rng_ready_i(rng_ready[ARM]),
      .key_valid_o(key_valid[ARM]),
      .key_o      (key_port[ARM]),
      .key_ack_i  (key_ack[ARM]),
      .sk_valid_i (sk_valid[ARM]),
      .sk_i       (sk[ARM]),
      .sk_ack_o   (sk_ack[ARM]),
      .tx_valid_i (tx_valid[ARM]),
      .tx_ready_i (tx_ready[ARM]),
      .tx_data_i  (tx_data[ARM]),
      .tx_last_i  (tx_last[ARM]),
      .tx_done_i  (tx_done[ARM]),
      .tx_status_i(tx_status[ARM]),
      .rx_valid_i (rx_valid[ARM]),
      .rx_ready_i (rx_ready[ARM]),
      .rx_data_i  (rx_data[ARM]),
      .rx_last_i  (rx_last[ARM])
  );

  tb_auth_pair_wb #(
      .NAME("head link bus")
  ) u_lwb_h (
      .clk_i   (clk_h),
      .rst_ni  (rst_n[HEAD]),
      .wb_cyc_o(lwb_cyc[HEAD]),
      .wb_stb_o(lwb_stb[HEAD]),
      .wb_we_o (lwb_we[HEAD]),
      .wb_adr_o(lwb_adr[HEAD]),
      .wb_dat_o(lwb_wdat[HEAD]),
      .wb_sel_o(lwb_sel[HEAD]),
      .wb_dat_i(lwb_rdat[HEAD]),
      .wb_ack_i(lwb_ack[HEAD]),
      .wb_err_i(lwb_err[HEAD])
  );

  tb_auth_pair_wb #(
      .NAME("head auth bus")
  ) u_awb_h (
      .clk_i   (clk_h),
      .rst_ni  (rst_n[HEAD]),
      .wb_cyc_o(awb_cyc[HEAD]),
      .wb_stb_o(awb_stb[HEAD]),
      .wb_we_o (awb_we[HEAD]),
      .wb_adr_o(awb_adr[HEAD]),
      .wb_dat_o(awb_wdat[HEAD]),
      .wb_sel_o(awb_sel[HEAD]),
      .wb_dat_i(awb_rdat[HEAD]),
      .wb_ack_i(awb_ack[HEAD]),
      .wb_err_i(awb_err[HEAD])
  );

  tb_auth_pair_wb #(
      .NAME("arm link bus")
  ) u_lwb_a (
      .clk_i   (clk_a),
      .rst_ni  (rst_n[ARM]),
      .wb_cyc_o(lwb_cyc[ARM]),
      .wb_stb_o(lwb_stb[ARM]),
      .wb_we_o (lwb_we[ARM]),
      .wb_adr_o(lwb_adr[ARM]),
      .wb_dat_o(lwb_wdat[ARM]),
      .wb_sel_o(lwb_sel[ARM]),
      .wb_dat_i(lwb_rdat[ARM]),
      .wb_ack_i(lwb_ack[ARM]),
      .wb_err_i(lwb_err[ARM])
  );

  tb_auth_pair_wb #(
      .NAME("arm auth bus")
  ) u_awb_a (
      .clk_i   (clk_a),
      .rst_ni  (rst_n[ARM]),
      .wb_cyc_o(awb_cyc[ARM]),
      .wb_stb_o(awb_stb[ARM]),
      .wb_we_o (awb_we[ARM]),
      .wb_adr_o(awb_adr[ARM]),
      .wb_dat_o(awb_wdat[ARM]),
      .wb_sel_o(awb_sel[ARM]),
      .wb_dat_i(awb_rdat[ARM]),
      .wb_ack_i(awb_ack[ARM]),
      .wb_err_i(awb_err[ARM])
  );

  tb_link_line u_line (
      .a_tx_i    (link_tx[HEAD]),
      .a_oe_i    (link_oe[HEAD]),
      .b_tx_i    (link_tx[ARM]),
      .b_oe_i    (link_oe[ARM]),
      .bench_tx_i(enc_tx),
      .bench_oe_i(enc_oe),
      .line_o    (line)
  );

  tb_link_enc u_enc (
      .tx_o(enc_tx),
      .oe_o(enc_oe)
  );

  tb_link_dec u_dec (
      .line_i    (line),
      .a_oe_i    (link_oe[HEAD]),
      .b_oe_i    (link_oe[ARM]),
      .bench_oe_i(enc_oe)
  );

  // The wire as the three drivers make it, without the injected glitches
  // and bit errors, and its decoder: under noise the frames are checked as
  // sent (the links' receivers still see the disturbed wire).
  tb_link_line u_line_driven (
      .a_tx_i    (link_tx[HEAD]),
      .a_oe_i    (link_oe[HEAD]),
      .b_tx_i    (link_tx[ARM]),
      .b_oe_i    (link_oe[ARM]),
      .bench_tx_i(enc_tx),
      .bench_oe_i(enc_oe),
      .line_o    (line_driven)
  );

  tb_link_dec u_dec_driven (
      .line_i    (line_driven),
      .a_oe_i    (link_oe[HEAD]),
      .b_oe_i    (link_oe[ARM]),
      .bench_oe_i(enc_oe)
  );

  // ---------------------------------------------------------------- helpers
  string test_name = "good";
  longint unsigned stim_rng = 64'd1;

  function automatic longint unsigned rand64();
    longint unsigned mixed;
    stim_rng = stim_rng + 64'h9E37_79B9_7F4A_7C15;
    mixed = stim_rng;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((rand64() >> 8) % longint'(limit));
  endfunction

  function automatic bit [127:0] rand128();
    return {rand64(), rand64()};
  endfunction

  function automatic bit [255:0] rand256();
    return {rand64(), rand64(), rand64(), rand64()};
  endfunction

  function automatic realtime period_ns(int side);
    return 2.0 * half_ns[side];
  endfunction

  function automatic realtime bit_ns(int side);
    return period_ns(side) * real'(bc[side]);
  endfunction

  task automatic cycles(input int side, input int unsigned n);
    if (side == HEAD) repeat (n) @(posedge clk_h);
    else repeat (n) @(posedge clk_a);
  endtask

  function automatic string side_name(int side);
    return side == HEAD ? "head" : "arm";
  endfunction

  // ---------------------------------------------------------------- buses
  task automatic bus(input int side, input bit to_auth, input bit we, input bit [11:0] adr,
                     input bit [31:0] data, output bit [31:0] rdata, output bit err,
                     output bit aborted);
    if (side == HEAD && to_auth) u_awb_h.access(we, adr, data, rdata, err, aborted);
    else if (side == HEAD) u_lwb_h.access(we, adr, data, rdata, err, aborted);
    else if (to_auth) u_awb_a.access(we, adr, data, rdata, err, aborted);
    else u_lwb_a.access(we, adr, data, rdata, err, aborted);
  endtask

  task automatic auth_wr(input int side, input bit [11:0] adr, input bit [31:0] data);
    bit [31:0] rdata;
    bit err, aborted;
    bus(side, 1'b1, 1'b1, adr, data, rdata, err, aborted);
    if (err && !aborted)
      fail($sformatf("%s auth: ERR on the write of 0x%08h to 0x%03h", side_name(side), data, adr));
  endtask

  task automatic auth_rd(input int side, input bit [11:0] adr, output bit [31:0] data);
    bit err, aborted;
    bus(side, 1'b1, 1'b0, adr, 32'h0, data, err, aborted);
    if (err && !aborted)
      fail($sformatf("%s auth: ERR on the read of 0x%03h", side_name(side), adr));
  endtask

  task automatic link_wr(input int side, input bit [11:0] adr, input bit [31:0] data);
    bit [31:0] rdata;
    bit err, aborted;
    bus(side, 1'b0, 1'b1, adr, data, rdata, err, aborted);
    if (err && !aborted)
      fail($sformatf("%s link: ERR on the write of 0x%08h to 0x%03h", side_name(side), data, adr));
  endtask

  task automatic link_rd(input int side, input bit [11:0] adr, output bit [31:0] data);
    bit err, aborted;
    bus(side, 1'b0, 1'b0, adr, 32'h0, data, err, aborted);
    if (err && !aborted)
      fail($sformatf("%s link: ERR on the read of 0x%03h", side_name(side), adr));
  endtask

  task automatic expect_auth(input int side, input bit [11:0] adr, input bit [31:0] want,
                             input string what);
    bit [31:0] got;
    auth_rd(side, adr, got);
    if (got !== want)
      fail($sformatf(
           "%s: %s auth 0x%03h reads 0x%08h, expected 0x%08h", what, side_name(side), adr, got, want
           ));
  endtask

  // ---------------------------------------------------------------- messages
  function automatic bytes_t vec_bytes(input bit [255:0] v, input int n);
    bytes_t b;
    for (int i = 0; i < n; i++) b.push_back(v[8*(n-1-i)+:8]);
    return b;
  endfunction

  function automatic bit [255:0] mac_of(input int dom, input bit [127:0] f1, input bit [127:0] f2,
                                        input bit [63:0] idv, input bit [255:0] k);
    bit [255:0] m;
    auth_dpi_mac(dom, f1, f2, idv, k, m);
    return m;
  endfunction

  function automatic bytes_t msg_m1(input bit [127:0] ra);
    bytes_t m = vec_bytes(256'(ra), 16);
    m.push_front(TChal);
    return m;
  endfunction

  function automatic bytes_t msg_m2(input bit [63:0] idv, input bit [127:0] rh,
                                    input bit [255:0] tag);
    bytes_t m = {TResp};
    m = {m, vec_bytes(256'(idv), 8), vec_bytes(256'(rh), 16), vec_bytes(tag, 32)};
    return m;
  endfunction

  function automatic bytes_t msg_m3(input bit [255:0] tag);
    bytes_t m = vec_bytes(tag, 32);
    m.push_front(TConf);
    return m;
  endfunction

  function automatic bytes_t msg_m4(input int code);
    bytes_t m = {TResult, 8'(code)};
    return m;
  endfunction

  function automatic bytes_t msg_p2(input bit [63:0] idv, input bit [255:0] k);
    bytes_t m = {TProvKey};
    m = {m, vec_bytes(256'(idv), 8), vec_bytes(k, 32)};
    return m;
  endfunction

  typedef bytes_t msgs_t[$];

  function automatic msgs_t msgs0();
    msgs_t m;
    return m;
  endfunction

  function automatic msgs_t msgs1(input bytes_t a);
    msgs_t m;
    m.push_back(a);
    return m;
  endfunction

  function automatic msgs_t msgs2(input bytes_t a, input bytes_t b);
    msgs_t m;
    m.push_back(a);
    m.push_back(b);
    return m;
  endfunction

  function automatic bytes_t one_byte(input byte unsigned b);
    bytes_t m;
    m.push_back(b);
    return m;
  endfunction

  function automatic bytes_t payload_of(input bytes_t frame);
    return frame[2:frame.size()-3];
  endfunction

  typedef int unsigned counts_t[16];

  // ---------------------------------------------------------------- disturbances
  // Times of glitches, bit errors and resets: a frame on the wire near one
  // of them is not held to the frame checks (its sender repeats it or the
  // session ends).
  realtime event_ns[$] = '{0.0};  // the outputs of both ends settle at reset
  bit check_driven = 1'b0;  // frames checked on the driven wire (noise runs)
  // A bit error stops the sender's frame too (its read-back sees a collision).
  always @(posedge u_line.invert) event_ns.push_back($realtime);
  bit wide_noise = 1'b0;  // glitches over FILTER: frames they hit are lost and repeated
  always @(posedge u_line.noise_invert) begin
    if (!check_driven || wide_noise) event_ns.push_back($realtime);
  end

  // Ends of the bench's own frames: both links answer one (the wire is
  // shared), so ACKs that overlap follow it.
  realtime inject_end_ns[$];

  function automatic bit disturbed(input realtime start_ns, input realtime end_ns,
                                   input realtime bit_time);
    foreach (event_ns[i]) begin
      if (event_ns[i] >= start_ns - 2.0 * bit_time && event_ns[i] <= end_ns + bit_time) return 1;
    end
    foreach (inject_end_ns[i]) begin
      if (start_ns >= inject_end_ns[i] && start_ns <= inject_end_ns[i] + 16.0 * bit_time) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------- wire check
  // Expected DATA payloads of each link in the running session, in order;
  // a payload equal to the one matched before is a repeat of the link.
  msgs_t exp_wire[2];
  int unsigned exp_index[2] = '{0, 0};
  int unsigned wire_frames = 0;
  int unsigned wire_data = 0;
  int unsigned wire_repeats = 0;
  int unsigned wire_disturbed = 0;
  int unsigned wire_injected = 0;
  int unsigned wire_empty = 0;
  realtime wire_busy_ns = 0.0;
  wire_frame_t recorded[2][$];  // every DATA frame of each link, checked good

  function automatic void set_wire_expect(input msgs_t head_msgs, input msgs_t arm_msgs);
    exp_wire[HEAD] = head_msgs;
    exp_wire[ARM] = arm_msgs;
    exp_index = '{0, 0};
  endfunction

  function automatic void check_frame(input wire_frame_t frame);
    int source = frame.source;
    realtime bit_time = bit_ns(source == ARM || source == 2 ? ARM : HEAD);
    bytes_t payload;
    wire_frames++;
    wire_busy_ns += frame.end_ns - frame.start_ns;
    if (source == 2) begin
      wire_injected++;
      return;
    end
    // A frame near a disturbance is excused only when it is bad; a good one
    // is checked as any other.
    if (source != HEAD && source != ARM || !(frame.delimiter_ok && frame.code_ok &&
        frame.timing_ok && frame.crc_ok && frame.complete) || frame.preamble_bits != Preamble) begin
      if (disturbed(frame.start_ns, frame.end_ns, bit_time)) begin
        wire_disturbed++;
        return;
      end
    end
    if (source != HEAD && source != ARM) begin
      fail($sformatf("wire: frame of no known sender: %s", frame_to_string(frame)));
      return;
    end
    if (!(frame.delimiter_ok && frame.code_ok && frame.timing_ok && frame.crc_ok && frame.complete)
        || frame.preamble_bits != Preamble) begin
      fail($sformatf("wire: bad frame from the %s: %s", side_name(source), frame_to_string(frame)));
      return;
    end
    if (frame.bytes[0][7:4] != 4'h0) fail("wire: reserved header bits set");
    if (frame.bytes[0][1:0] != 2'(TYPE_DATA)) begin
      if (frame.bytes[1] != 0 || frame.bytes[0][3])
        fail($sformatf("wire: ACK/NAK not of length 0 with SYNC 0: %s", frame_to_string(frame)));
      return;
    end
    // A DATA frame of length 0 carries no message (a SYNC frame, link
    // specification section 8.2).
    if (frame.bytes[1] == 0) begin
      wire_empty++;
      return;
    end
    wire_data++;
    recorded[source].push_back(frame);
    payload = frame.bytes[2:frame.bytes.size()-3];
    if (exp_index[source] < exp_wire[source].size()
        && payload == exp_wire[source][exp_index[source]]) begin
      exp_index[source]++;
    end else if (exp_index[source] > 0 && payload == exp_wire[source][exp_index[source]-1]) begin
      wire_repeats++;
    end else begin
      fail($sformatf(
           "wire: DATA from the %s %s, expected %s",
           side_name(
               source
           ),
           bytes_to_string(
               payload
           ),
           exp_index[source] < exp_wire[source].size() ? bytes_to_string(
               exp_wire[source][exp_index[source]]
           ) : "no further message"
           ));
    end
  endfunction

  task automatic drain_frames();
    if (check_driven) begin
      while (u_dec_driven.frames.size() != 0) check_frame(u_dec_driven.frames.pop_front());
      u_dec.frames.delete();
    end else begin
      while (u_dec.frames.size() != 0) check_frame(u_dec.frames.pop_front());
      u_dec_driven.frames.delete();
    end
  endtask

  always begin
    #(200.0);
    drain_frames();
  end

  // All expected messages seen (prefix_ok: a leading part is enough).
  task automatic close_wire(input string what, input bit prefix_ok = 1'b0);
    // The decoder ends a frame 1.6 bit periods after its last edge.
    #(4.0 * (bit_ns(HEAD) > bit_ns(ARM) ? bit_ns(HEAD) : bit_ns(ARM)));
    drain_frames();
    for (int s = 0; s < 2; s++) begin
      if (!prefix_ok && exp_index[s] != exp_wire[s].size())
        fail($sformatf(
             "%s: %0d of %0d messages of the %s seen on the wire",
             what,
             exp_index[s],
             exp_wire[s].size(),
             side_name(
                 s
             )
             ));
    end
  endtask

  // ---------------------------------------------------------------- frame activity
  // Frames started by each link (open-drain: link_oe_o high while low), for
  // the phase triggers of the reset test.
  realtime oe_change_ns[2] = '{0.0, 0.0};
  realtime frame_start_ns[2] = '{0.0, 0.0};
  int unsigned frame_starts[2] = '{0, 0};

  always @(link_oe[HEAD]) begin
    if (link_oe[HEAD] === 1'b1 && $realtime - oe_change_ns[HEAD] > 2.0 * bit_ns(HEAD)) begin
      frame_start_ns[HEAD] = $realtime;
      frame_starts[HEAD]++;
    end
    oe_change_ns[HEAD] = $realtime;
  end
  always @(link_oe[ARM]) begin
    if (link_oe[ARM] === 1'b1 && $realtime - oe_change_ns[ARM] > 2.0 * bit_ns(ARM)) begin
      frame_start_ns[ARM] = $realtime;
      frame_starts[ARM]++;
    end
    oe_change_ns[ARM] = $realtime;
  end

  function automatic bit link_active(input int side);
    return $realtime - oe_change_ns[side] < 1.5 * bit_ns(side);
  endfunction

  // Waits until neither link has driven the wire for the given bit periods.
  task automatic wait_quiet(input real bits);
    realtime longest = bit_ns(HEAD) > bit_ns(ARM) ? bit_ns(HEAD) : bit_ns(ARM);
    while ($realtime - oe_change_ns[HEAD] < bits * longest ||
           $realtime - oe_change_ns[ARM] < bits * longest || u_enc.busy)
      #(longest / 4.0);
  endtask

  // ---------------------------------------------------------------- processors
  // Each end's processor serves its puf_auth interrupt: DONE and ERROR
  // record the END (STATUS), LOCK records LOCK_LEFT; at the arm, ID_RX looks
  // ID_H up in the database and writes K and KEY_DONE, or ABORT for an
  // unknown head; after a provisioning END with code 0 it stores ID_H and
  // PROV_K.
  typedef struct {
    int code;
    int remote;
    int link_code;
    bit [31:0] status;
    realtime time_ns;
  } end_t;

  end_t ends[2][$];
  int unsigned lock_events[2] = '{0, 0};
  bit [31:0] lock_left_seen[2];
  bit cpu_on[2] = '{1'b0, 1'b0};
  bit [255:0] db[bit [63:0]];
  int unsigned id_rx_count = 0;
  int unsigned unknown_heads = 0;
  bit hold_key = 1'b0;  // the arm's processor leaves KEY_WAIT unanswered
  bit hold_abort = 1'b0;  // ... and answers ABORT when released
  bit prov_pending = 1'b0;
  int unsigned provisioned = 0;
  bit [255:0] prov_k_read;
  bit [63:0] prov_id_read;
  bit [31:0] prov_k_after;

  task automatic service(input int side);
    bit [31:0] v, st, data;
    bit err, aborted;
    bus(side, 1'b1, 1'b0, AuIrqStatus, 32'h0, v, err, aborted);
    if (aborted) return;
    if (v == 0) begin
      cycles(side, 1);
      return;
    end
    auth_wr(side, AuIrqStatus, v);
    if (v[3]) begin
      auth_rd(side, AuLockLeft, lock_left_seen[side]);
      lock_events[side]++;
    end
    if (v[0] || v[1]) begin
      end_t e;
      auth_rd(side, AuStatus, st);
      e.code = st[11:8];
      e.remote = st[15:12];
      e.link_code = st[19:16];
      e.status = st;
      e.time_ns = $realtime;
      ends[side].push_back(e);
      if (side == ARM && prov_pending && e.code == CodeOk) begin
        auth_rd(ARM, AuIdHLo, data);
        prov_id_read[31:0] = data;
        auth_rd(ARM, AuIdHHi, data);
        prov_id_read[63:32] = data;
        for (int i = 0; i < 8; i++) begin
          auth_rd(ARM, AuProvK0 + 12'(4 * i), data);
          prov_k_read[255-32*i-:32] = data;
        end
        auth_rd(ARM, AuProvK0, prov_k_after);
        db[prov_id_read] = prov_k_read;
        provisioned++;
      end
      if (side == ARM) prov_pending = 1'b0;
    end
    if (side == ARM && v[2]) begin
      bit [63:0] id;
      id_rx_count++;
      auth_rd(ARM, AuIdHLo, data);
      id[31:0] = data;
      auth_rd(ARM, AuIdHHi, data);
      id[63:32] = data;
      while (hold_key && cpu_on[ARM]) @(negedge clk_a);
      if (!cpu_on[ARM]) return;
      if (hold_abort || !db.exists(id)) begin
        if (!db.exists(id)) unknown_heads++;
        auth_wr(ARM, AuCtrl, CtrlAbort);
      end else begin
        for (int i = 0; i < 8; i++) auth_wr(ARM, AuKey0 + 12'(4 * i), db[id][255-32*i-:32]);
        auth_wr(ARM, AuCtrl, CtrlKeyDone);
      end
    end
  endtask

  initial
    forever begin
      wait (cpu_on[HEAD] && auth_irq[HEAD] === 1'b1);
      service(HEAD);
    end
  initial
    forever begin
      wait (cpu_on[ARM] && auth_irq[ARM] === 1'b1);
      service(ARM);
    end

  // ---------------------------------------------------------------- set-up
  bit [63:0] head_id;
  bit [255:0] head_key;  // K on the head's key port
  int unsigned fail_limit[2] = '{3, 3};
  int unsigned lock_base[2] = '{256, 256};
  int unsigned lock_shift[2] = '{6, 6};

  task automatic configure_link(input int side);
    link_wr(side, REG_CTRL, CTRL_ROUTE | CTRL_OD);
    link_wr(side, REG_BIT_CYCLES, bc[side]);
    link_wr(side, REG_PREAMBLE, Preamble);
    link_wr(side, REG_FILTER, filter);
    link_wr(side, REG_TURNAROUND, Turnaround);
    link_wr(side, REG_ACK_TIMEOUT, AckTimeout);
    link_wr(side, REG_RETRY_LIMIT, RetryLimit);
    link_wr(side, REG_STUCK_LIMIT, StuckLimit);
    link_wr(side, REG_CTRL, CTRL_EN | CTRL_ROUTE | CTRL_OD);
  endtask

  // CTRL.EN written 0 and 1 again (link specification section 12): the
  // sequence state back at its reset values, the way an integrator clears
  // a link after a session that someone else's frame has disturbed.
  task automatic relink(input int side);
    link_wr(side, REG_CTRL, CTRL_ROUTE | CTRL_OD);
    link_wr(side, REG_CTRL, CTRL_EN | CTRL_ROUTE | CTRL_OD);
  endtask

  task automatic offer_key(input bit [255:0] k);
    int unsigned taken = u_port_h.keys_taken;
    realtime limit = $realtime + 4000.0 * period_ns(HEAD);
    bit [31:0] st;
    head_key = k;
    u_port_h.key_offer_value = k;
    u_port_h.key_offer = 1'b1;
    while (u_port_h.keys_taken == taken && $realtime < limit) @(negedge clk_h);
    if (u_port_h.keys_taken == taken) fail("head: key port not acknowledged");
    cycles(HEAD, 145);
    auth_rd(HEAD, AuStatus, st);
    if (!st[1]) fail("head: KEY_LOADED low 145 cycles after the key was taken");
  endtask

  task automatic configure_auth(input int side);
    auth_wr(side, AuMsgTimeout, MsgTimeoutBits * bc[side]);
    auth_wr(side, AuLockCfg, {16'(lock_base[side]), 4'h0, 4'(lock_shift[side]), 8'(fail_limit[side])
            });
    auth_wr(side, AuIrqEnable, 32'hF);
    if (side == HEAD) auth_wr(HEAD, AuConfig, 32'h1);
  endtask

  // Expected counters of each end (section 7.5).
  int unsigned exp_ok[2] = '{0, 0};
  int unsigned exp_fail[2] = '{0, 0};
  int unsigned exp_consec[2] = '{0, 0};
  int unsigned exp_lock_count[2] = '{0, 0};
  int unsigned exp_prov[2] = '{0, 0};
  int unsigned exp_lock_ticks[2] = '{0, 0};

  function automatic bit code_counts(input int code);
    return code inside {CodeMac, CodeFormat, CodeLink, CodeTimeoutMsg, CodeTimeoutRng, 6,
                        CodeProvDenied, CodeRefused};
  endfunction

  function automatic void expect_end(input int side, input int code, input bit prov = 1'b0);
    if (code == CodeOk) begin
      if (prov) exp_prov[side]++;
      else begin
        exp_ok[side]++;
        exp_consec[side] = 0;
      end
    end else begin
      exp_fail[side]++;
      if (code_counts(code)) begin
        int ticks;
        if (exp_consec[side] < 255) exp_consec[side]++;
        ticks = auth_dpi_lock_ticks(exp_consec[side], fail_limit[side], lock_base[side],
                                    lock_shift[side]);
        if (ticks != 0) begin
          exp_lock_ticks[side] = ticks;
          exp_lock_count[side]++;
        end
      end
    end
  endfunction

  task automatic check_counters(input int side, input string what);
    expect_auth(side, AuOkCount, exp_ok[side], {what, ": OK_COUNT"});
    expect_auth(side, AuFailCount, exp_fail[side], {what, ": FAIL_COUNT"});
    expect_auth(side, AuConsec, exp_consec[side], {what, ": CONSEC"});
    expect_auth(side, AuLockCount, exp_lock_count[side], {what, ": LOCK_COUNT"});
    expect_auth(side, AuProvCount, exp_prov[side], {what, ": PROV_COUNT"});
  endtask

  task automatic reset_counts(input int side);
    exp_ok[side] = 0;
    exp_fail[side] = 0;
    exp_consec[side] = 0;
    exp_lock_count[side] = 0;
    exp_prov[side] = 0;
  endtask

  // Reset of one end: its link, its puf_auth and its bench ports.
  task automatic assert_reset(input int side);
    cpu_on[side] = 1'b0;
    event_ns.push_back($realtime);
    rst_n[side] = 1'b0;
    if (side == HEAD) begin
      u_port_h.rng_q.delete();
      u_port_h.key_offer = 1'b0;
    end else begin
      u_port_a.rng_q.delete();
    end
  endtask

  task automatic release_reset(input int side);
    cycles(side, 3);
    if (side == HEAD) @(negedge clk_h);
    else @(negedge clk_a);
    rst_n[side] = 1'b1;
    event_ns.push_back($realtime);
    cycles(side, 2);
    reset_counts(side);
    cpu_on[side] = 1'b1;
  endtask

  task automatic init_end(input int side);
    configure_link(side);
    configure_auth(side);
    if (side == HEAD) offer_key(head_key);
  endtask

  task automatic set_clocks(input real difference, input bit one_mbit);
    half_ns[HEAD] = 1.25;
    half_ns[ARM]  = 1.25 / (1.0 + difference);
    half_ns[ARM]  = real'(longint'(half_ns[ARM] * 1000.0)) / 1000.0;
    for (int s = 0; s < 2; s++) bc[s] = one_mbit ? int'(1000.0 / period_ns(s)) : 16;
    filter = one_mbit ? 2 : 1;
    for (int s = 0; s < 2; s++) begin
      u_dec.period_ns[s]  = period_ns(s);
      u_dec.bit_cycles[s] = bc[s];
      u_dec.open_drain[s] = 1'b1;
    end
    u_dec.period_ns[2] = period_ns(ARM);
    u_dec.bit_cycles[2] = bc[ARM];
    u_dec.open_drain[2] = 1'b1;
    u_dec.pullup_ns = u_line.pullup_ns;
    u_dec_driven.period_ns = u_dec.period_ns;
    u_dec_driven.bit_cycles = u_dec.bit_cycles;
    u_dec_driven.open_drain = u_dec.open_drain;
    u_dec_driven.pullup_ns = u_line.pullup_ns;
    $display(
        "clocks: head %0.3f ns BIT_CYCLES %0d (%0.4f Mbit/s), arm %0.3f ns BIT_CYCLES %0d (%0.4f Mbit/s), difference %0.1f %%",
        period_ns(HEAD), bc[HEAD], 1000.0 / bit_ns(HEAD), period_ns(ARM), bc[ARM], 1000.0 / bit_ns(
        ARM), (period_ns(HEAD) / period_ns(ARM) - 1.0) * 100.0);
  endtask

  // ---------------------------------------------------------------- sessions
  typedef struct {
    bit [127:0] ra;
    bit [127:0] rh;
    bit [63:0]  id;
    bit [255:0] kh;  // K at the head
    bit [255:0] ka;  // K the arm's database gives for id
  } session_t;

  function automatic session_t new_session();
    session_t s;
    s.ra = rand128();
    s.rh = rand128();
    s.id = head_id;
    s.kh = head_key;
    s.ka = db.exists(head_id) ? db[head_id] : '0;
    return s;
  endfunction

  function automatic void push_nonce(input int side, input bit [127:0] r);
    if (side == HEAD) begin
      u_port_h.rng_q.delete();
      for (int i = 3; i >= 0; i--) u_port_h.rng_q.push_back(r[32*i+:32]);
    end else begin
      u_port_a.rng_q.delete();
      for (int i = 3; i >= 0; i--) u_port_a.rng_q.push_back(r[32*i+:32]);
    end
  endfunction

  function automatic bytes_t good_m2(input session_t s);
    return msg_m2(s.id, s.rh, mac_of(8'hD1, s.ra, s.rh, s.id, s.kh));
  endfunction

  function automatic bytes_t good_m3(input session_t s);
    return msg_m3(mac_of(8'hD2, s.rh, s.ra, s.id, s.ka));
  endfunction

  // State at a session's start, to see what it adds.
  int unsigned mark_ends[2];
  int unsigned mark_sk[2];
  int unsigned mark_tx[2];
  int unsigned mark_rx[2];
  realtime start_ns;

  task automatic mark();
    for (int s = 0; s < 2; s++) mark_ends[s] = ends[s].size();
    mark_sk[HEAD] = u_port_h.sk_got.size();
    mark_sk[ARM]  = u_port_a.sk_got.size();
    mark_tx[HEAD] = u_port_h.tx_msgs.size();
    mark_tx[ARM]  = u_port_a.tx_msgs.size();
    mark_rx[HEAD] = u_port_h.rx_msgs.size();
    mark_rx[ARM]  = u_port_a.rx_msgs.size();
  endtask

  task automatic arm_command(input bit [31:0] ctrl);
    start_ns = $realtime;
    auth_wr(ARM, AuCtrl, ctrl);
  endtask

  // Waits for the END of one end after the mark; code_mask: bit c set for
  // every code c allowed. Returns the code, or -1 after the limit.
  task automatic wait_end(input int side, input int unsigned code_mask, input string what,
                          input realtime limit_ns, output int code, input int nth = 0);
    realtime limit = $realtime + limit_ns;
    int index = mark_ends[side] + nth;
    code = -1;
    while (ends[side].size() <= index && $realtime < limit) #(50.0);
    if (ends[side].size() <= index) begin
      fail($sformatf("%s: no END at the %s", what, side_name(side)));
      return;
    end
    code = ends[side][index].code;
    if (!code_mask[code])
      fail($sformatf(
           "%s: %s ended with code %0d (STATUS 0x%08h), expected mask 0x%04h",
           what,
           side_name(
               side
           ),
           code,
           ends[side][index].status,
           code_mask
           ));
    if (ends[side].size() > index + 1)
      fail($sformatf(
           "%s: %0d ENDs at the %s", what, ends[side].size() - mark_ends[side], side_name(side)));
  endtask

  function automatic realtime session_limit();
    return 2.0 * real'(MsgTimeoutBits) * (bit_ns(HEAD) > bit_ns(ARM) ? bit_ns(HEAD) : bit_ns(ARM));
  endfunction

  function automatic int sk_count(input int side);
    return side == HEAD ? u_port_h.sk_got.size() : u_port_a.sk_got.size();
  endfunction

  task automatic expect_no_sk(input string what);
    for (int s = 0; s < 2; s++) begin
      if (sk_count(s) != mark_sk[s])
        fail($sformatf("%s: a session key at the %s", what, side_name(s)));
      if (sk_valid[s] !== 1'b0)
        fail($sformatf("%s: sk_valid_o high at the %s", what, side_name(s)));
    end
  endtask

  // Messages offered by one end's puf_auth and those the other end's
  // puf_auth took, since the mark, against the expected ones.
  task automatic check_streams(input string what, input int side, input msgs_t want_sent,
                               input msgs_t want_taken, input bit taken_prefix = 1'b0);
    msgs_t sent;
    msgs_t got;
    int far = 1 - side;
    if (side == HEAD) begin
      for (int i = mark_tx[HEAD]; i < u_port_h.tx_msgs.size(); i++)
      sent.push_back(u_port_h.tx_msgs[i]);
      for (int i = mark_rx[ARM]; i < u_port_a.rx_msgs.size(); i++)
      got.push_back(u_port_a.rx_msgs[i]);
    end else begin
      for (int i = mark_tx[ARM]; i < u_port_a.tx_msgs.size(); i++)
      sent.push_back(u_port_a.tx_msgs[i]);
      for (int i = mark_rx[HEAD]; i < u_port_h.rx_msgs.size(); i++)
      got.push_back(u_port_h.rx_msgs[i]);
    end
    if (sent != want_sent)
      fail($sformatf(
           "%s: the %s's puf_auth offered %0d messages, expected %0d%s",
           what,
           side_name(
               side
           ),
           sent.size(),
           want_sent.size(),
           sent.size() > 0 ? {" (first ", bytes_to_string(
               sent[0]
           ), ")"} : ""
           ));
    if (taken_prefix && got.size() > want_taken.size()) got = got[0:want_taken.size()-1];
    if (got != want_taken)
      fail($sformatf(
           "%s: the %s's puf_auth took %0d messages of the %s, expected %0d%s",
           what,
           side_name(
               far
           ),
           got.size(),
           side_name(
               side
           ),
           want_taken.size(),
           got.size() > 0 ? {" (last ", bytes_to_string(
               got[got.size()-1]
           ), ")"} : ""
           ));
  endtask

  int unsigned sessions_ok = 0;
  realtime e2e_ns[$];

  // A good session: M1 .. M4 on the wire as the model gives them, END 0 at
  // both ends, both session keys equal to the model's SK.
  task automatic good_session(input string what);
    session_t s = new_session();
    msgs_t head_msgs;
    msgs_t arm_msgs;
    bit [255:0] want_sk = mac_of(8'hD3, s.ra, s.rh, s.id, s.kh);
    int code;
    realtime limit;
    if (s.ka != s.kh) fail({what, ": bench: the database K differs from the head's"});
    head_msgs = msgs2(good_m2(s), msg_m4(CodeOk));
    arm_msgs  = msgs2(msg_m1(s.ra), good_m3(s));
    set_wire_expect(head_msgs, arm_msgs);
    push_nonce(HEAD, s.rh);
    push_nonce(ARM, s.ra);
    mark();
    arm_command(CtrlStart);
    wait_end(ARM, 1 << CodeOk, what, session_limit(), code);
    wait_end(HEAD, 1 << CodeOk, what, session_limit(), code);
    limit = $realtime + 2000.0 * period_ns(HEAD);
    while ((sk_count(
        HEAD
    ) == mark_sk[HEAD] || sk_count(
        ARM
    ) == mark_sk[ARM]) && $realtime < limit)
      #(10.0);
    if (sk_count(HEAD) != mark_sk[HEAD] + 1 || sk_count(ARM) != mark_sk[ARM] + 1) begin
      fail($sformatf(
           "%s: session keys: head %0d, arm %0d",
           what,
           sk_count(
               HEAD
           ) - mark_sk[HEAD],
           sk_count(
               ARM
           ) - mark_sk[ARM]
           ));
    end else begin
      realtime done_ns;
      if (u_port_h.sk_got[mark_sk[HEAD]] !== want_sk)
        fail($sformatf("%s: head SK %h, model %h", what, u_port_h.sk_got[mark_sk[HEAD]], want_sk));
      if (u_port_a.sk_got[mark_sk[ARM]] !== want_sk)
        fail($sformatf("%s: arm SK %h, model %h", what, u_port_a.sk_got[mark_sk[ARM]], want_sk));
      done_ns = u_port_h.sk_time_ns[mark_sk[HEAD]] > u_port_a.sk_time_ns[mark_sk[ARM]] ?
          u_port_h.sk_time_ns[mark_sk[HEAD]] : u_port_a.sk_time_ns[mark_sk[ARM]];
      e2e_ns.push_back(done_ns - start_ns);
    end
    close_wire(what);
    check_streams(what, HEAD, head_msgs, head_msgs);
    check_streams(what, ARM, arm_msgs, arm_msgs);
    expect_end(HEAD, CodeOk);
    expect_end(ARM, CodeOk);
    sessions_ok++;
  endtask

  // A session that fails: M1 from the arm; the codes of both ends, what the
  // wire carries (head_msgs, arm_msgs), no session key. code_h -1: the head
  // has no END.
  task automatic failed_session(input string what, input msgs_t head_msgs, input msgs_t arm_msgs,
                                input int code_h, input int code_a);
    int code;
    set_wire_expect(head_msgs, arm_msgs);
    mark();
    arm_command(CtrlStart);
    wait_end(ARM, 1 << code_a, what, session_limit(), code);
    if (code_h >= 0) wait_end(HEAD, 1 << code_h, what, session_limit(), code);
    close_wire(what);
    expect_no_sk(what);
    check_streams(what, ARM, arm_msgs, arm_msgs);
    check_streams(what, HEAD, head_msgs, head_msgs);
    if (code_h >= 0) expect_end(HEAD, code_h);
    expect_end(ARM, code_a);
  endtask

  // ---------------------------------------------------------------- tests
  task automatic test_good(input int count);
    for (int i = 0; i < count; i++) good_session($sformatf("good session %0d", i));
    for (int s = 0; s < 2; s++) check_counters(s, "good sessions");
  endtask

  // PROVISION end to end: an unknown head is aborted by the arm's
  // processor; with provision_en_i high the arm obtains ID_H and K (P2) and
  // then authenticates the head; with it low P1 is refused (PROV_DENIED at
  // the head, REFUSED with REMOTE 11 at the arm).
  task automatic test_provision();
    session_t s;
    int code;
    bit [31:0] v;
    s = new_session();
    push_nonce(HEAD, s.rh);
    push_nonce(ARM, s.ra);
    failed_session("unknown head", msgs1(good_m2(s)), msgs1(msg_m1(s.ra)), CodeTimeoutMsg,
                   CodeAbort);
    if (unknown_heads != 1) fail("the arm's processor did not see an unknown head");
    // Provisioning, provision_en_i high.
    @(negedge clk_h);
    provision_en = 1'b1;
    set_wire_expect(msgs1(msg_p2(head_id, head_key)), msgs1(one_byte(TProvReq)));
    mark();
    prov_pending = 1'b1;
    arm_command(CtrlProvision);
    wait_end(ARM, 1 << CodeOk, "PROVISION", session_limit(), code);
    wait_end(HEAD, 1 << CodeOk, "PROVISION", session_limit(), code);
    close_wire("PROVISION");
    check_streams("PROVISION", ARM, msgs1(one_byte(TProvReq)), msgs1(one_byte(TProvReq)));
    check_streams("PROVISION", HEAD, msgs1(msg_p2(head_id, head_key)), msgs1(
                  msg_p2(head_id, head_key)));
    expect_no_sk("PROVISION");
    expect_end(HEAD, CodeOk, 1'b1);
    expect_end(ARM, CodeOk, 1'b1);
    if (provisioned != 1) fail("PROVISION: the arm's processor stored no entry");
    if (prov_id_read !== head_id)
      fail($sformatf("PROVISION: ID_H %h, head %h", prov_id_read, head_id));
    if (prov_k_read !== head_key) fail("PROVISION: PROV_K differs from the head's K");
    if (prov_k_after !== 32'h0) fail("PROVISION: PROV_K[0] not 0 after the read of PROV_K[7]");
    good_session("first session after provisioning");
    // provision_en_i low: refused.
    @(negedge clk_h);
    provision_en = 1'b0;
    set_wire_expect(msgs1(msg_m4(CodeProvDenied)), msgs1(one_byte(TProvReq)));
    mark();
    prov_pending = 1'b1;
    arm_command(CtrlProvision);
    wait_end(ARM, 1 << CodeRefused, "PROVISION refused", session_limit(), code);
    wait_end(HEAD, 1 << CodeProvDenied, "PROVISION refused", session_limit(), code);
    if (ends[ARM].size() > mark_ends[ARM] && ends[ARM][mark_ends[ARM]].remote != CodeProvDenied)
      fail($sformatf("PROVISION refused: STATUS.REMOTE %0d", ends[ARM][mark_ends[ARM]].remote));
    close_wire("PROVISION refused");
    check_streams("PROVISION refused", ARM, msgs1(one_byte(TProvReq)), msgs1(one_byte(TProvReq)));
    check_streams("PROVISION refused", HEAD, msgs1(msg_m4(CodeProvDenied)), msgs1(
                  msg_m4(CodeProvDenied)));
    expect_no_sk("PROVISION refused");
    expect_end(HEAD, CodeProvDenied);
    expect_end(ARM, CodeRefused);
    if (provisioned != 1) fail("PROVISION refused: the database changed");
    auth_rd(ARM, AuProvK0, v);
    if (v !== 0) fail("PROVISION refused: PROV_K not 0");
    good_session("session after the refused PROVISION");
    for (int side = 0; side < 2; side++) check_counters(side, "provisioning");
  endtask

  // Counterfeit head (wrong K on the key port) or counterfeit arm (wrong K
  // in its database): the arm's T_H' differs, it ends MAC and sends nothing,
  // the head times out; no session key. The counterfeit end has FAIL_LIMIT 3
  // (reset value) and locks at the third failure, the other has 10:
  // a locked head answers RESULT(LOCKED) (arm REFUSED, REMOTE 8), a locked
  // arm ends LOCKED without a message. After the lockout and the right K a
  // session succeeds.
  task automatic test_counterfeit(input int wrong_side);
    bit [255:0] good_k = head_key;
    bit [255:0] bad_k = rand256();
    int locker = wrong_side;
    bit [31:0] v;
    realtime limit;
    if (wrong_side == HEAD) offer_key(bad_k);
    else db[head_id] = bad_k;
    for (int n = 1; n <= 3; n++) begin
      session_t s = new_session();
      push_nonce(HEAD, s.rh);
      push_nonce(ARM, s.ra);
      failed_session($sformatf("counterfeit %s %0d", side_name(wrong_side), n), msgs1(good_m2(s)),
                     msgs1(msg_m1(s.ra)), CodeTimeoutMsg, CodeMac);
    end
    cycles(locker, 100);
    if (lock_events[locker] != 1) fail($sformatf("no LOCK interrupt at the %s", side_name(locker)));
    if (lock_events[1-locker] != 0)
      fail($sformatf("LOCK interrupt at the %s", side_name(1 - locker)));
    if (lock_left_seen[locker] != exp_lock_ticks[locker])
      fail($sformatf(
           "LOCK_LEFT %0d at the lockout, model %0d", lock_left_seen[locker], exp_lock_ticks[locker]
           ));
    auth_rd(locker, AuStatus, v);
    if (!v[3]) fail("STATUS.LOCKED low in the lockout");
    if (v[1]) fail("STATUS.KEY_LOADED high in the lockout");
    for (int side = 0; side < 2; side++) check_counters(side, "three failures");
    // A request in the lockout.
    if (locker == HEAD) begin
      session_t s = new_session();
      push_nonce(ARM, s.ra);
      failed_session("session with the head locked", msgs1(msg_m4(CodeLocked)), msgs1(msg_m1(s.ra)),
                     CodeLocked, CodeRefused);
      if (ends[ARM][mark_ends[ARM]].remote != CodeLocked)
        fail($sformatf("STATUS.REMOTE %0d, expected LOCKED", ends[ARM][mark_ends[ARM]].remote));
    end else begin
      session_t s = new_session();
      push_nonce(ARM, s.ra);
      failed_session("session with the arm locked", msgs0(), msgs0(), -1, CodeLocked);
      cycles(HEAD, 200);
      if (ends[HEAD].size() != mark_ends[HEAD]) fail("an END at the head for a locked arm");
    end
    for (int side = 0; side < 2; side++) check_counters(side, "request in the lockout");
    // Wait the lockout out.
    limit = $realtime + real'(exp_lock_ticks[locker] + 8) * 1024.0 * period_ns(locker);
    do begin
      cycles(locker, 2000);
      auth_rd(locker, AuLockLeft, v);
    end while (v != 0 && $realtime < limit);
    if (v != 0) fail("the lockout did not end");
    if (wrong_side == HEAD || locker == HEAD) offer_key(good_k);
    db[head_id] = good_k;
    good_session("good session after the lockout");
    for (int side = 0; side < 2; side++) check_counters(side, "after the lockout");
  endtask

  // Frame bytes for the bench encoder: header with the SEQ and SYNC that the
  // impersonated end's link would send next (its STATUS), a payload and the
  // recomputed CRC.
  task automatic frame_as(input int side, input bytes_t payload, output bytes_t frame);
    bit [31:0] st;
    link_rd(side, REG_STATUS, st);
    frame = build_frame(header_byte(TYPE_DATA, st[5], st[6]), payload);
  endtask

  task automatic inject(input int side, input bytes_t frame);
    u_enc.period_ns = period_ns(side);
    u_enc.bit_cycles = bc[side];
    u_enc.open_drain = 1'b1;
    u_dec.period_ns[2] = period_ns(side);
    u_dec.bit_cycles[2] = bc[side];
    u_dec_driven.period_ns[2] = period_ns(side);
    u_dec_driven.bit_cycles[2] = bc[side];
    wait_quiet(10.0);
    u_enc.send_frame(frame, Preamble);
    inject_end_ns.push_back($realtime);
  endtask

  // M3 stand-in: the arm's processor holds KEY_WAIT, the bench sends the
  // given M3 frame to the head, the head answers RESULT(code_h); the
  // processor then aborts. No session key. Both links are cleared before
  // (so that the SEQ and SYNC of the frame are known to be new at the head)
  // and after (the bench frame leaves the sequence state of both ends out
  // of step). The arm's link hears the bench frame too; its puf_auth drops
  // what comes after M2 in IDLE.
  task automatic injected_m3(input string what, input session_t s, input bytes_t bench_bytes,
                             input bit payload_only, input int code_h);
    bytes_t frame = bench_bytes;
    int code;
    int unsigned ids = id_rx_count;
    realtime limit = $realtime + session_limit();
    set_wire_expect(msgs2(good_m2(s), msg_m4(code_h)), msgs1(msg_m1(s.ra)));
    push_nonce(HEAD, s.rh);
    push_nonce(ARM, s.ra);
    hold_key   = 1'b1;
    hold_abort = 1'b1;
    relink(HEAD);
    relink(ARM);
    mark();
    arm_command(CtrlStart);
    while (id_rx_count == ids && $realtime < limit) #(50.0);
    if (id_rx_count == ids) fail({what, ": no ID_RX at the arm"});
    // The SEQ and SYNC the arm's link would give M3, after M1.
    if (payload_only) frame_as(ARM, bench_bytes, frame);
    inject(ARM, frame);
    wait_end(HEAD, 1 << code_h, what, session_limit(), code);
    wait_quiet(10.0);
    hold_key = 1'b0;
    wait_end(ARM, 1 << CodeAbort, what, session_limit(), code);
    hold_abort = 1'b0;
    close_wire(what);
    expect_no_sk(what);
    check_streams(what, HEAD, msgs2(good_m2(s), msg_m4(code_h)), msgs1(good_m2(s)), 1'b1);
    check_streams(what, ARM, msgs1(msg_m1(s.ra)), msgs2(msg_m1(s.ra), payload_of(frame)));
    expect_end(HEAD, code_h);
    expect_end(ARM, CodeAbort);
    relink(HEAD);
    relink(ARM);
  endtask

  // M2 stand-in: the head's rng stream stalls (the head stays in RNG and
  // ends TIMEOUT_RNG), the bench sends the given M2 frame to the arm, which
  // ends with code_a. No session key. Both links are cleared before and
  // after, as for M3; the head's link hears the bench frame as a duplicate
  // of the arm's M1 and does not deliver it.
  task automatic injected_m2(input string what, input session_t s, input bytes_t bench_bytes,
                             input bit payload_only, input int code_a);
    bytes_t frame = bench_bytes;
    int code;
    realtime limit = $realtime + session_limit();
    set_wire_expect(msgs0(), msgs1(msg_m1(s.ra)));
    push_nonce(HEAD, s.rh);
    push_nonce(ARM, s.ra);
    u_port_h.rng_stall = 1'b1;
    auth_wr(HEAD, AuRngTimeout, 3000 * bc[HEAD]);
    relink(HEAD);
    relink(ARM);
    mark();
    arm_command(CtrlStart);
    while (u_port_h.rx_msgs.size() == mark_rx[HEAD] && $realtime < limit) #(50.0);
    // SYNC 0 and the SEQ of the arm's M1 (the opposite of the arm's next):
    // new at the arm, whose link was cleared, and a duplicate at the head,
    // whose link hears the frame too and so does not deliver it.
    if (payload_only) begin
      bit [31:0] st;
      wait_quiet(10.0);  // M1's ACK is in: the arm's SEQ has toggled
      link_rd(ARM, REG_STATUS, st);
      frame = build_frame(header_byte(TYPE_DATA, !st[5], 1'b0), bench_bytes);
    end
    inject(HEAD, frame);
    wait_end(ARM, 1 << code_a, what, session_limit(), code);
    wait_end(HEAD, 1 << CodeTimeoutRng, what, session_limit(), code);
    close_wire(what);
    expect_no_sk(what);
    check_streams(what, ARM, msgs1(msg_m1(s.ra)), msgs1(msg_m1(s.ra)));
    check_streams(what, HEAD, msgs0(), msgs1(payload_of(frame)));
    if (u_port_h.tx_msgs.size() != mark_tx[HEAD]) fail({what, ": the head sent a message"});
    expect_end(HEAD, CodeTimeoutRng);
    expect_end(ARM, code_a);
    u_port_h.rng_stall = 1'b0;
    auth_wr(HEAD, AuRngTimeout, 32'h0000_1000);
    relink(HEAD);
    relink(ARM);
  endtask

  function automatic bytes_t frame_bytes(input wire_frame_t frame);
    return frame.bytes;
  endfunction

  // A recorded M3 frame, then a recorded M2 frame, replayed byte for byte
  // in new sessions: refused (head MAC, arm MAC), no session key; a good
  // session after each.
  task automatic test_replay();
    session_t s;
    bytes_t   old_m2;
    bytes_t   old_m3;
    recorded[HEAD].delete();
    recorded[ARM].delete();
    good_session("recorded session");
    if (recorded[HEAD].size() < 1 || recorded[ARM].size() < 2) begin
      fail("no frames recorded");
      return;
    end
    old_m2 = frame_bytes(recorded[HEAD][0]);
    old_m3 = frame_bytes(recorded[ARM][1]);
    $display("recorded M2 frame %s", bytes_to_string(old_m2));
    $display("recorded M3 frame %s", bytes_to_string(old_m3));
    s = new_session();
    injected_m3("replayed M3", s, old_m3, 1'b0, CodeMac);
    good_session("good after the replayed M3");
    s = new_session();
    injected_m2("replayed M2", s, old_m2, 1'b0, CodeMac);
    if (u_port_a.rx_msgs.size() == 0 || u_port_a.rx_msgs[$][0] != TResp)
      fail("replayed M2: the arm's puf_auth did not take it");
    good_session("good after the replayed M2");
    for (int side = 0; side < 2; side++) check_counters(side, "replay");
  endtask

  // One byte of a genuine M3 (the model's T_A of this session) or M2 (the
  // model's M2 for a fresh R_H) changed, the frame's CRC recomputed: type
  // byte FORMAT, ID_H an unknown head (the processor aborts), any other
  // byte MAC. A good session after each.
  task automatic test_tamper();
    int m3_positions[4] = '{0, 1, 17, 32};
    int m2_positions[4] = '{0, 3, 15, 40};
    foreach (m3_positions[i]) begin
      session_t s = new_session();
      bytes_t   m = good_m3(s);
      m[m3_positions[i]] ^= 8'(1 << rand_below(8));
      injected_m3($sformatf("M3 byte %0d changed", m3_positions[i]), s, m, 1'b1,
                  m3_positions[i] == 0 ? CodeFormat : CodeMac);
      good_session($sformatf("good after M3 byte %0d", m3_positions[i]));
    end
    foreach (m2_positions[i]) begin
      session_t s = new_session();
      bytes_t m = good_m2(s);
      int code = m2_positions[i] == 0 ? CodeFormat : m2_positions[i] <= 8 ? CodeAbort : CodeMac;
      int unsigned unknown = unknown_heads;
      m[m2_positions[i]] ^= 8'(1 << rand_below(8));
      injected_m2($sformatf("M2 byte %0d changed", m2_positions[i]), s, m, 1'b1, code);
      if (code == CodeAbort && unknown_heads != unknown + 1)
        fail("changed ID_H: the arm's processor did not take it for an unknown head");
      good_session($sformatf("good after M2 byte %0d", m2_positions[i]));
    end
    for (int side = 0; side < 2; side++) check_counters(side, "tamper");
  endtask

  // Bit errors: a half bit inverted in some frames (never in two of the
  // three last frames, so each message gets through in its attempts); the
  // links repeat, every session succeeds.
  bit errors_on = 1'b0;
  int unsigned errors_injected = 0;
  always begin
    int unsigned seen[2];
    int unsigned frames_seen = 0;
    int unsigned last_hit = 0;
    wait (errors_on);
    seen = frame_starts;
    while (errors_on) begin
      int side;
      wait (frame_starts[HEAD] != seen[HEAD] || frame_starts[ARM] != seen[ARM] || !errors_on);
      if (!errors_on) break;
      side = frame_starts[ARM] != seen[ARM] ? ARM : HEAD;
      seen = frame_starts;
      frames_seen++;
      if (frames_seen - last_hit >= 3 && rand_below(3) == 0) begin
        last_hit = frames_seen;
        errors_injected++;
        u_line.disturb(real'(20 + rand_below(26)) * bit_ns(side) + bit_ns(side) / 4.0, bit_ns(side
                       ) / 2.0);
      end
    end
  end

  task automatic test_noise(input int count, input bit bit_errors);
    counts_t counts[2];
    check_driven = 1'b1;
    if (bit_errors) errors_on = 1'b1;
    else begin
      realtime shortest = period_ns(HEAD) < period_ns(ARM) ? period_ns(HEAD) : period_ns(ARM);
      real gap_bits = 40.0;
      real width_cycles = real'(filter) - 0.4 / shortest;
      void'($value$plusargs("noise_gap_bits=%f", gap_bits));
      // +noise_width_cycles=W: glitches of W cycles of the faster clock;
      // by default just under FILTER cycles, so the filter removes them.
      void'($value$plusargs("noise_width_cycles=%f", width_cycles));
      wide_noise = width_cycles > real'(filter);
      u_line.noise_width_ns = width_cycles * shortest;
      u_line.noise_gap_ns = gap_bits * bit_ns(HEAD);
      u_line.noise_on = 1'b1;
      $display("glitches of %0.2f ns, one per %0.0f ns on average", u_line.noise_width_ns,
               u_line.noise_gap_ns);
    end
    for (int i = 0; i < count; i++)
      good_session($sformatf("session %0d with %s", i, bit_errors ? "bit errors" : "glitches"));
    u_line.noise_on = 1'b0;
    errors_on = 1'b0;
    for (int s = 0; s < 2; s++) begin
      read_counts(s, counts[s]);
      $display("%s link counters: %s", side_name(s), counts_to_string(counts[s]));
      check_counters(s, "noise");
    end
    $display("glitches %0d, bit errors injected %0d, disturbed frames %0d, repeats %0d",
             u_line.glitch_count, errors_injected, wire_disturbed, wire_repeats);
    if (bit_errors && (errors_injected == 0 || counts[HEAD][12] + counts[ARM][12] == 0))
      fail("no bit error made a link repeat a frame");
    if (!bit_errors && u_line.glitch_count == 0) fail("no glitch");
    if (wide_noise && counts[HEAD][12] + counts[ARM][12] == 0)
      fail("no glitch over FILTER made a link repeat a frame");
  endtask

  task automatic read_counts(input int side, output counts_t counts);
    bit [31:0] data;
    counts[0] = 0;
    for (int code = 1; code <= 10; code++) begin
      link_rd(side, err_addr(code), data);
      counts[code] = data;
    end
    for (int i = 0; i < 5; i++) begin
      link_rd(side, REG_TX_FRAMES + 12'(4 * i), data);
      counts[11+i] = data;
    end
  endtask

  function automatic string counts_to_string(counts_t counts);
    return $sformatf(
        "NO_ACK %0d COLL %0d STUCK %0d LEN %0d DIS %0d VIOL %0d CRC %0d OVF %0d CUT %0d FMT %0d | TX %0d RETRY %0d ACKED %0d RX %0d DUP %0d",
        counts[1],
        counts[2],
        counts[3],
        counts[4],
        counts[5],
        counts[6],
        counts[7],
        counts[8],
        counts[9],
        counts[10],
        counts[11],
        counts[12],
        counts[13],
        counts[14],
        counts[15]
    );
  endfunction

  // Reset of one end in the middle of each phase of a session; the other
  // end ends with a timeout or a link failure (the codes each phase allows),
  // no session key at either end, and after the reset end is released and
  // set up again a retried session succeeds.
  localparam int NPhases = 7;
  function automatic string phase_name(input int phase);
    case (phase)
      0: return "M1 on the wire";
      1: return "head between M1 and M2";
      2: return "M2 on the wire";
      3: return "arm between M2 and M3";
      4: return "M3 on the wire";
      5: return "head between M3 and M4";
      default: return "M4 on the wire";
    endcase
  endfunction

  // Waits until the side's link is 60 bit periods into a frame (longer
  // than an ACK, so a DATA frame) that started after the given frame count.
  task automatic wait_data_frame(input int side, input int unsigned after);
    forever begin
      realtime started;
      wait (frame_starts[side] > after);
      started = frame_start_ns[side];
      after   = frame_starts[side];
      #(60.0 * bit_ns(side));
      if (link_active(side) && frame_start_ns[side] == started) return;
    end
  endtask

  task automatic reach_phase(input int phase, input int frame_bits);
    int unsigned frames;
    case (phase)
      0, 4: begin
        wait (u_port_a.tx_msgs.size() > mark_tx[ARM] + (phase == 4 ? 1 : 0));
        frames = frame_starts[ARM];
        wait_data_frame(ARM, frames);
        #(real'(rand_below(frame_bits - 66)) * bit_ns(ARM));
      end
      2, 6: begin
        wait (u_port_h.tx_msgs.size() > mark_tx[HEAD] + (phase == 6 ? 1 : 0));
        frames = frame_starts[HEAD];
        wait_data_frame(HEAD, frames);
        #(real'(rand_below(frame_bits - 66)) * bit_ns(HEAD));
      end
      1, 5: begin
        wait (u_port_h.rx_msgs.size() > mark_rx[HEAD] + (phase == 5 ? 1 : 0));
        cycles(HEAD, 5 + rand_below(125));
      end
      default: begin
        wait (u_port_a.rx_msgs.size() > mark_rx[ARM]);
        cycles(ARM, 20 + rand_below(280));
      end
    endcase
  endtask

  task automatic test_reset(input int side);
    // Codes the other end may end with, per phase (bit masks).
    int unsigned head_reset_masks[NPhases] = '{
        1 << CodeLink,
        (1 << CodeLink) | (1 << CodeTimeoutMsg),
        1 << CodeTimeoutMsg,
        1 << CodeLink,
        1 << CodeLink,
        (1 << CodeLink) | (1 << CodeTimeoutMsg),
        1 << CodeTimeoutMsg
    };
    int unsigned arm_reset_masks[NPhases] = '{
        0,
        1 << CodeLink,
        1 << CodeLink,
        (1 << CodeLink) | (1 << CodeTimeoutMsg),
        1 << CodeTimeoutMsg,
        1 << CodeLink,
        1 << CodeLink
    };
    int frame_bits_of[NPhases] = '{171, 0, 507, 0, 315, 0, 67};
    int other = 1 - side;
    int first_phase = 0;
    int last_phase = NPhases - 1;
    void'($value$plusargs("first_phase=%d", first_phase));
    void'($value$plusargs("last_phase=%d", last_phase));
    // A good session first, so that no reset falls in the first message of
    // an end after its own reset; +no_warmup resets in the very first
    // session (the pattern of link specification section 16 in which the
    // message after a reset can be taken for a duplicate).
    if (!$test$plusargs("no_warmup")) good_session("session before the resets");
    for (int phase = first_phase; phase <= last_phase; phase++) begin
      string what = $sformatf("%s reset, %s", side_name(side), phase_name(phase));
      session_t s = new_session();
      int unsigned mask = side == HEAD ? head_reset_masks[phase] : arm_reset_masks[phase];
      int code;
      set_wire_expect(msgs2(good_m2(s), msg_m4(CodeOk)), msgs2(msg_m1(s.ra), good_m3(s)));
      push_nonce(HEAD, s.rh);
      push_nonce(ARM, s.ra);
      mark();
      arm_command(CtrlStart);
      reach_phase(phase, frame_bits_of[phase]);
      $display("%s at %0.1f ns", what, $realtime);
      assert_reset(side);
      if (mask != 0) begin
        wait_end(other, mask, what, session_limit(), code);
        if (code >= 0) begin
          expect_end(other, code);
          $display("%s: the %s ended with code %0d (LINK_CODE %0d)", what, side_name(other), code,
                   ends[other][mark_ends[other]].link_code);
        end
      end else begin
        #(real'(MsgTimeoutBits) * bit_ns(other));
        if (ends[other].size() != mark_ends[other])
          fail($sformatf("%s: an END at the %s", what, side_name(other)));
      end
      close_wire(what, 1'b1);
      expect_no_sk(what);
      release_reset(side);
      init_end(side);
      check_counters(other, what);
      good_session($sformatf("retried session after the %s", what));
    end
    for (int s = 0; s < 2; s++) check_counters(s, "resets");
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int  seed;
    int  count = 2;
    real difference = 0.0;
    bit  one_mbit;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) stim_rng = longint'(seed);
    void'($value$plusargs("count=%d", count));
    if ($value$plusargs("difference_pct=%f", difference)) difference = difference / 100.0;
    one_mbit = $test$plusargs("one_mbit");
    u_line.pullup_ns = 1.0;
    u_line_driven.pullup_ns = 1.0;
    u_line.noise_rng = stim_rng ^ 64'h3333;
    u_enc.rng = stim_rng ^ 64'h4444;
    set_clocks(difference, one_mbit);
    head_id  = {rand64()};
    id_h_pin = head_id;
    head_key = rand256();
    if (test_name != "provision") db[head_id] = head_key;
    // The end that is not counterfeit locks later (section 9.2).
    // LOCK_BASE 128 ticks (half the reset value) keeps the wait short and
    // still outlasts the head's MSG_TIMEOUT before the request in the lockout.
    if (test_name == "counterfeit_head") begin
      fail_limit[ARM] = 10;
      lock_base[HEAD] = 128;
    end
    if (test_name == "counterfeit_arm") begin
      fail_limit[HEAD] = 10;
      lock_base[ARM]   = 128;
    end
    rst_n[HEAD] = 1'b0;
    rst_n[ARM]  = 1'b0;
    fork
      release_reset(HEAD);
      release_reset(ARM);
    join
    fork
      init_end(HEAD);
      init_end(ARM);
    join
    case (test_name)
      "good": test_good(count);
      "provision": test_provision();
      "counterfeit_head": test_counterfeit(HEAD);
      "counterfeit_arm": test_counterfeit(ARM);
      "replay": test_replay();
      "tamper": test_tamper();
      "noise": test_noise(count, 1'b0);
      "errors": test_noise(count, 1'b1);
      "reset_head": test_reset(HEAD);
      "reset_arm": test_reset(ARM);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (test_name == "good" && e2e_ns.size() != 0) begin
      realtime worst = 0.0;
      realtime sum = 0.0;
      // The wire alone (link specification section 8.7): each message's
      // DATA frame, the turnaround, the ACK and the turnaround before the
      // next frame, in the head's bit periods; the last ACK ends the session.
      int unsigned lengths[4] = '{17, 57, 33, 2};
      string rate_name;
      string sign_name;
      int unsigned wire_bits = 0;
      foreach (lengths[i])
      wire_bits += frame_bits(Preamble, lengths[i]) + 2 * Turnaround + frame_bits(Preamble, 0);
      wire_bits -= Turnaround;
      rate_name = one_mbit ? "1 Mbit/s" : "clk/16";
      sign_name = period_ns(ARM) < period_ns(HEAD) ? "+" : "";
      foreach (e2e_ns[i]) begin
        sum += e2e_ns[i];
        if (e2e_ns[i] > worst) worst = e2e_ns[i];
      end
      $display(
          "MEASURE auth_pair end-to-end START to both session keys at %s, arm clock %s%0.1f %%: %0.2f us worst, %0.2f us mean over %0d sessions (%0.0f head cycles; frames and turnarounds alone, in the head's bit periods, %0.2f us)",
          rate_name, sign_name, (period_ns(HEAD) / period_ns(ARM) - 1.0) * 100.0, worst / 1000.0,
          sum / real'(e2e_ns.size()) / 1000.0, e2e_ns.size(), worst / period_ns(HEAD),
          real'(wire_bits) * bit_ns(HEAD) / 1000.0);
    end
    $display(
        "wire: %0d frames, %0d DATA with a message, %0d DATA of length 0, %0d repeats, %0d near a disturbance, %0d from the bench",
        wire_frames, wire_data, wire_empty, wire_repeats, wire_disturbed, wire_injected);
    $display("%0d good sessions", sessions_ok);
    if (sessions_ok == 0) fail("no good session");
    if (u_port_h.errors + u_port_a.errors + u_lwb_h.protocol_errors + u_awb_h.protocol_errors
        + u_lwb_a.protocol_errors + u_awb_a.protocol_errors != 0)
      fail("bench port or bus errors");
    `TB_FINISH
  end

endmodule
