// ARM bench of puf_auth (ROLE 1): the bench plays the HEAD, the link's client
// streams, the arm's processor (key database, KEY words, PROV_K) and the rng
// stream; expected messages, MACs, session keys and lockout lengths from the
// C reference over DPI (tests/model/auth).
`timescale 1ns / 1ps
`include "tb_common.svh"

module tb_auth_arm;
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

  typedef byte unsigned bytes_t[$];

  // Register offsets (specification section 11.2).
  localparam bit [11:0] AdrId = 12'h000;
  localparam bit [11:0] AdrParam = 12'h004;
  localparam bit [11:0] AdrCtrl = 12'h010;
  localparam bit [11:0] AdrStatus = 12'h014;
  localparam bit [11:0] AdrIrqStatus = 12'h018;
  localparam bit [11:0] AdrIrqEnable = 12'h01C;
  localparam bit [11:0] AdrConfig = 12'h020;
  localparam bit [11:0] AdrMsgTimeout = 12'h024;
  localparam bit [11:0] AdrRngTimeout = 12'h028;
  localparam bit [11:0] AdrKeyTimeout = 12'h02C;
  localparam bit [11:0] AdrLockCfg = 12'h030;
  localparam bit [11:0] AdrLockLeft = 12'h034;
  localparam bit [11:0] AdrIdHLo = 12'h038;
  localparam bit [11:0] AdrIdHHi = 12'h03C;
  localparam bit [11:0] AdrOkCount = 12'h040;
  localparam bit [11:0] AdrFailCount = 12'h044;
  localparam bit [11:0] AdrConsec = 12'h048;
  localparam bit [11:0] AdrLockCount = 12'h04C;
  localparam bit [11:0] AdrProvCount = 12'h050;
  localparam bit [11:0] AdrKey0 = 12'h080;
  localparam bit [11:0] AdrProvK0 = 12'h0A0;

  // CTRL bits (section 11.2).
  localparam bit [31:0] CtrlStart = 32'h01;
  localparam bit [31:0] CtrlProvision = 32'h02;
  localparam bit [31:0] CtrlKeyDone = 32'h04;
  localparam bit [31:0] CtrlAbort = 32'h08;
  localparam bit [31:0] CtrlClear = 32'h10;

  // IRQ causes (section 12).
  localparam bit [31:0] IrqDone = 32'h1;
  localparam bit [31:0] IrqError = 32'h2;
  localparam bit [31:0] IrqIdRx = 32'h4;
  localparam bit [31:0] IrqLock = 32'h8;

  // Codes (section 9.1).
  localparam int CodeOk = 0;
  localparam int CodeMac = 1;
  localparam int CodeFormat = 2;
  localparam int CodeLink = 3;
  localparam int CodeTimeoutMsg = 4;
  localparam int CodeTimeoutRng = 5;
  localparam int CodeTimeoutKey = 6;
  localparam int CodeNokey = 7;
  localparam int CodeLocked = 8;
  localparam int CodeAlarm = 9;
  localparam int CodeSelftest = 10;
  localparam int CodeProvDenied = 11;
  localparam int CodeRefused = 12;
  localparam int CodeAbort = 13;

  // Types and domains (section 4).
  localparam byte unsigned TChal = 8'h11;
  localparam byte unsigned TResp = 8'h12;
  localparam byte unsigned TConf = 8'h13;
  localparam byte unsigned TResult = 8'h14;
  localparam byte unsigned TProvReq = 8'h21;
  localparam byte unsigned TProvKey = 8'h22;
  localparam int D1 = 8'hD1;
  localparam int D2 = 8'hD2;
  localparam int D3 = 8'hD3;

  // States (section 7.1, STATUS.STATE).
  localparam int StIdle = 0;
  localparam int StDecide = 1;
  localparam int StRng = 2;
  localparam int StTx = 3;
  localparam int StTxWait = 4;
  localparam int StRx = 5;
  localparam int StKeyWait = 6;
  localparam int StMid = 7;
  localparam int StMac = 8;
  localparam int StCmp = 9;
  localparam int StEnd = 10;

  localparam int unsigned TickCycles = 1024;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                wb_cyc;
  logic                wb_stb;
  logic                wb_we;
  logic        [ 11:0] wb_adr;
  logic        [ 31:0] wb_wdat;
  logic        [  3:0] wb_sel;
  logic        [ 31:0] wb_rdat;
  logic                wb_ack;
  logic                wb_err;
  logic                wb_stall;
  logic                irq;
  logic                lnk_tx_valid;
  logic                lnk_tx_ready;
  logic        [  7:0] lnk_tx_data;
  logic                lnk_tx_last;
  logic                lnk_tx_done;
  logic        [  3:0] lnk_tx_status;
  logic                lnk_rx_valid;
  logic                lnk_rx_ready;
  logic        [  7:0] lnk_rx_data;
  logic                lnk_rx_last;
  logic                key_valid;
  logic        [255:0] key_port;
  logic                key_ack;
  logic                rng_valid;
  logic                rng_ready;
  logic        [ 31:0] rng_data;
  logic                alarm;
  logic                selftest_fail;
  logic                provision_en;
  logic        [ 63:0] id_h;
  logic                sk_valid;
  logic        [255:0] sk;
  logic                sk_ack;

  int unsigned         cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  `TB_FAIL_DECL(cycle, 20)
  `TB_WATCHDOG(clk, 8_000_000)

  puf_auth #(
      .ROLE(1)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wb_cyc_i       (wb_cyc),
      .wb_stb_i       (wb_stb),
      .wb_we_i        (wb_we),
      .wb_adr_i       (wb_adr),
      .wb_dat_i       (wb_wdat),
      .wb_sel_i       (wb_sel),
      .wb_dat_o       (wb_rdat),
      .wb_ack_o       (wb_ack),
      .wb_err_o       (wb_err),
      .wb_stall_o     (wb_stall),
      .irq_o          (irq),
      .lnk_tx_valid_o (lnk_tx_valid),
      .lnk_tx_ready_i (lnk_tx_ready),
      .lnk_tx_data_o  (lnk_tx_data),
      .lnk_tx_last_o  (lnk_tx_last),
      .lnk_tx_done_i  (lnk_tx_done),
      .lnk_tx_status_i(lnk_tx_status),
      .lnk_rx_valid_i (lnk_rx_valid),
      .lnk_rx_ready_o (lnk_rx_ready),
      .lnk_rx_data_i  (lnk_rx_data),
      .lnk_rx_last_i  (lnk_rx_last),
      .key_valid_i    (key_valid),
      .key_i          (key_port),
      .key_ack_o      (key_ack),
      .rng_valid_i    (rng_valid),
      .rng_ready_o    (rng_ready),
      .rng_data_i     (rng_data),
      .alarm_i        (alarm),
      .selftest_fail_i(selftest_fail),
      .provision_en_i (provision_en),
      .id_h_i         (id_h),
      .sk_valid_o     (sk_valid),
      .sk_o           (sk),
      .sk_ack_i       (sk_ack)
  );

  // The sequencer's state and the HMAC engine's done strobe, read only to
  // place an event in a given step (the one-cycle DECIDE and CMP steps) and
  // to confirm where it acted; no expected value comes from them.
  logic [4:0] dut_state;
  logic       dut_mac_done;
  assign dut_state    = u_dut.u_fsm.fsm_state_q;
  assign dut_mac_done = u_dut.u_hmac.hmac_fsm_done_o;

  // ------------------------------------------------------------ link RX side
  // Messages the bench delivers to the block, one byte per transfer, held
  // until taken (link specification 4.1); rx_hold_at stops the offer after
  // that many bytes of the message (a message still arriving).
  bytes_t      rx_queue          [$];
  bytes_t      rx_cur;
  int          rx_pos = 0;
  bit          rx_active = 1'b0;
  int          rx_hold_at = -1;
  int unsigned rx_last_cycle = 0;
  int unsigned rx_taken = 0;

  always @(posedge clk) begin : rx_source
    if (!rst_n) begin
      rx_active = 1'b0;
      lnk_rx_valid <= 1'b0;
      lnk_rx_data  <= 8'($urandom);
      lnk_rx_last  <= 1'b0;
    end else begin
      if (lnk_rx_valid && lnk_rx_ready) begin
        if (rx_pos == rx_cur.size() - 1) begin
          rx_active = 1'b0;
          rx_last_cycle = cycle;
          rx_taken++;
        end else begin
          rx_pos++;
        end
      end
      if (!rx_active && rx_queue.size() != 0) begin
        rx_cur = rx_queue.pop_front();
        rx_pos = 0;
        rx_active = 1'b1;
      end
      lnk_rx_valid <= rx_active && !(rx_hold_at >= 0 && rx_pos >= rx_hold_at);
      lnk_rx_data  <= rx_active ? rx_cur[rx_pos] : 8'($urandom);
      lnk_rx_last  <= rx_active && rx_pos == rx_cur.size() - 1;
    end
  end

  // ------------------------------------------------------------ link TX side
  // The link's TX client stream: ready except while a message is in flight,
  // one done strobe per message after tx_done_delay cycles with the next
  // status of tx_status_q (0 when empty); tx_hold_done withholds strobes and
  // tx_stall_at holds ready low once the message has that many bytes.
  bytes_t            tx_msgs              [$];
  bytes_t            tx_cur;
  bit                tx_in_flight = 1'b0;
  int unsigned       tx_bytes = 0;
  int unsigned       tx_done_cycle = 0;
  int                tx_countdown = 0;
  int                tx_done_delay = 20;
  int                tx_stall_at = -1;
  bit                tx_hold_done = 1'b0;
  bit          [3:0] tx_status_q          [$];
  bytes_t            tx_cuts              [$];
  bit                tx_cut_status = 1'b0;

  always @(posedge clk) begin : tx_sink
    if (!rst_n) begin
      tx_in_flight = 1'b0;
      tx_cur = {};
      lnk_tx_ready  <= 1'b1;
      lnk_tx_done   <= 1'b0;
      lnk_tx_status <= 4'd0;
    end else begin
      bit strobe;
      strobe = 1'b0;
      if (lnk_tx_valid && tx_in_flight)
        fail("lnk_tx_valid_o high while the previous message is in flight");
      if (lnk_tx_valid && lnk_tx_ready) begin
        tx_cur.push_back(lnk_tx_data);
        tx_bytes++;
        if (lnk_tx_last) begin
          // A cut message (section 7.6) is 256 bytes: the link drops it
          // (LENGTH) with its strobe at once; it is kept apart for checks.
          tx_cut_status = (tx_cur.size() == 256);
          if (tx_cut_status) tx_cuts.push_back(tx_cur);
          else tx_msgs.push_back(tx_cur);
          tx_cur = {};
          tx_in_flight = 1'b1;
          tx_countdown = tx_cut_status ? 0 : tx_done_delay;
        end
      end else if (tx_in_flight && !tx_hold_done) begin
        if (tx_countdown <= 0) begin
          strobe = 1'b1;
          tx_in_flight = 1'b0;
          tx_done_cycle = cycle + 1;
        end else begin
          tx_countdown--;
        end
      end
      lnk_tx_done <= strobe;
      if (strobe && tx_cut_status) lnk_tx_status <= 4'd4;
      else if (strobe) lnk_tx_status <= tx_status_q.size() != 0 ? tx_status_q.pop_front() : 4'd0;
      lnk_tx_ready <= !tx_in_flight && !strobe &&
          !(tx_stall_at >= 0 && tx_cur.size() >= tx_stall_at);
    end
  end

  // ------------------------------------------------------------ rng stream
  bit          [31:0] rng_q            [$];
  bit                 rng_stall = 1'b0;
  int unsigned        rng_taken = 0;

  always @(posedge clk) begin : rng_source
    if (rng_valid && rng_ready) begin
      void'(rng_q.pop_front());
      rng_taken++;
    end
    rng_valid <= rst_n && rng_q.size() != 0 && !rng_stall;
    rng_data  <= rng_q.size() != 0 ? rng_q[0] : $urandom;
  end

  // +rng_gaps: the rng stream drops valid in random cycles.
  bit rng_gaps = 1'b0;
  always @(negedge clk) if (rng_gaps) rng_stall = ($urandom_range(2) == 0);

  // ------------------------------------------------------------ ignored inputs
  // The ARM ignores the key port, provision_en_i and id_h_i (section 3):
  // they change at random and key_ack_o stays 0.
  always @(posedge clk) begin : ignored_inputs
    if (!rst_n || $urandom_range(31) == 0) begin
      key_valid    <= 1'($urandom);
      key_port     <= {8{$urandom}};
      provision_en <= 1'($urandom);
      id_h         <= {$urandom, $urandom};
    end
    if (rst_n && key_ack !== 1'b0) fail("key_ack_o not 0 in the ARM role");
    if (rst_n && wb_stall !== 1'b0) fail("wb_stall_o not 0");
  end

  // ------------------------------------------------------------ session key
  // sk_valid_o may rise only where the bench expects a session key.
  bit   sk_expected = 1'b0;
  logic sk_valid_prev = 1'b0;
  always @(posedge clk) begin
    if (rst_n && sk_valid === 1'b1 && sk_valid_prev !== 1'b1 && !sk_expected)
      fail("sk_valid_o rose outside a good session");
    sk_valid_prev <= sk_valid;
  end

  // ------------------------------------------------------------ interrupt
  // irq_rise_cycle is recorded at the rising edge after the one that raised
  // irq_o: a falling-edge wait for irq_o waits one more cycle before reading it.
  int unsigned irq_rise_cycle = 0;
  logic        irq_prev = 1'b0;
  always @(posedge clk) begin
    if (irq === 1'b1 && irq_prev !== 1'b1) irq_rise_cycle = cycle;
    irq_prev <= irq;
  end

  // ------------------------------------------------------------ Wishbone
  // The request is driven from the current negative edge (accepted at the
  // next rising edge); the response is sampled one cycle later.
  task automatic wb_access_now(input bit we, input bit [11:0] adr, input bit [31:0] data,
                               input bit [3:0] sel, output bit [31:0] rdata, output bit err);
    wb_cyc  = 1'b1;
    wb_stb  = 1'b1;
    wb_we   = we;
    wb_adr  = adr;
    wb_wdat = data;
    wb_sel  = sel;
    @(negedge clk);
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    wb_we  = 1'b0;
    rdata  = wb_rdat;
    err    = wb_err;
    if (wb_ack !== 1'b1 && wb_err !== 1'b1)
      fail($sformatf("no ACK or ERR for the access at 0x%03h", adr));
    if (wb_ack === 1'b1 && wb_err === 1'b1) fail("ACK and ERR together");
    if (we && wb_rdat !== 32'h0) fail("wb_dat_o not 0 after a write");
  endtask

  task automatic wb_access(input bit we, input bit [11:0] adr, input bit [31:0] data,
                           input bit [3:0] sel, output bit [31:0] rdata, output bit err);
    @(negedge clk);
    wb_access_now(we, adr, data, sel, rdata, err);
  endtask

  task automatic wr(input bit [11:0] adr, input bit [31:0] data);
    bit [31:0] rdata;
    bit err;
    wb_access(1'b1, adr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("ERR on the write of 0x%08h to 0x%03h", data, adr));
  endtask

  task automatic rd(input bit [11:0] adr, output bit [31:0] data);
    bit err;
    wb_access(1'b0, adr, 32'h0, 4'hF, data, err);
    if (err) fail($sformatf("ERR on the read of 0x%03h", adr));
  endtask

  task automatic expect_rd(input bit [11:0] adr, input bit [31:0] want, input string what);
    bit [31:0] got;
    rd(adr, got);
    if (got !== want)
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, adr, got, want));
  endtask

  task automatic expect_err(input bit we, input bit [11:0] adr, input bit [31:0] data,
                            input bit [3:0] sel, input string what);
    bit [31:0] rdata;
    bit err;
    wb_access(we, adr, data, sel, rdata, err);
    if (!err) fail($sformatf("%s: no ERR", what));
    if (rdata !== 32'h0) fail($sformatf("%s: wb_dat_o 0x%08h with ERR", what, rdata));
  endtask

  // ------------------------------------------------------------ expectations
  int unsigned exp_ok = 0;
  int unsigned exp_fail = 0;
  int unsigned exp_consec = 0;
  int unsigned exp_lock_count = 0;
  int unsigned exp_prov = 0;
  int unsigned fail_limit = 3;
  int unsigned lock_shift_max = 6;
  int unsigned lock_base = 256;
  int unsigned exp_lock_left = 0;
  bit exp_lock_started = 1'b0;
  int unsigned sessions_ok = 0;
  bit [31:0] last_irq_status = 0;

  function automatic bit counts(input int code);
    return code inside {CodeMac, CodeFormat, CodeLink, CodeTimeoutMsg, CodeTimeoutRng,
                        CodeTimeoutKey, CodeProvDenied, CodeRefused};
  endfunction

  function automatic int unsigned sat32_inc(input int unsigned v);
    return v == 32'hFFFF_FFFF ? v : v + 1;
  endfunction

  // Section 7.5 and 9.2 bookkeeping.
  task automatic expect_end(input int code, input bit provisioning = 1'b0);
    exp_lock_started = 1'b0;
    if (code == CodeOk) begin
      if (provisioning) exp_prov = sat32_inc(exp_prov);
      else begin
        exp_ok = sat32_inc(exp_ok);
        exp_consec = 0;
      end
    end else begin
      exp_fail = sat32_inc(exp_fail);
      if (counts(code)) begin
        int unsigned ticks;
        if (exp_consec < 255) exp_consec++;
        ticks = auth_dpi_lock_ticks(exp_consec, fail_limit, lock_base, lock_shift_max);
        if (ticks != 0) begin
          exp_lock_left = ticks;
          exp_lock_count = sat32_inc(exp_lock_count);
          exp_lock_started = 1'b1;
        end
      end
    end
  endtask

  task automatic check_counters(input string what);
    expect_rd(AdrOkCount, exp_ok, {what, ": OK_COUNT"});
    expect_rd(AdrFailCount, exp_fail, {what, ": FAIL_COUNT"});
    expect_rd(AdrConsec, exp_consec, {what, ": CONSEC"});
    expect_rd(AdrLockCount, exp_lock_count, {what, ": LOCK_COUNT"});
    expect_rd(AdrProvCount, exp_prov, {what, ": PROV_COUNT"});
  endtask

  // ------------------------------------------------------------ messages
  function automatic bytes_t vec_bytes(input bit [255:0] v, input int n);
    bytes_t b;
    for (int i = 0; i < n; i++) b.push_back(v[8*(n-1-i)+:8]);
    return b;
  endfunction

  function automatic string hex(input bytes_t b);
    string s = "";
    foreach (b[i]) s = {s, $sformatf("%02x", b[i])};
    return s;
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

  // M2 of the bench HEAD holding key k, answering R_A.
  function automatic bytes_t head_m2(input bit [127:0] ra, input bit [127:0] rh,
                                     input bit [63:0] idv, input bit [255:0] k);
    return msg_m2(idv, rh, mac_of(D1, ra, rh, idv, k));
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

  function automatic bit [127:0] rand128();
    bit [127:0] v;
    for (int i = 0; i < 4; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  function automatic bit [255:0] rand256();
    bit [255:0] v;
    for (int i = 0; i < 8; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  // ------------------------------------------------------------ bench helpers
  task automatic push_nonce(input bit [127:0] r, input int words = 4);
    @(negedge clk);
    rng_q.delete();
    for (int i = 3; i >= 4 - words; i--) rng_q.push_back(r[32*i+:32]);
  endtask

  task automatic send(input bytes_t m);
    @(negedge clk);
    rx_queue.push_back(m);
  endtask

  // Waits for the next message the block sends.
  task automatic get_tx(output bytes_t m, output bit got, input int unsigned limit = 20000);
    int unsigned start = cycle;
    got = 1'b0;
    @(negedge clk);
    while (tx_msgs.size() == 0) begin
      if (cycle - start > limit) return;
      @(negedge clk);
    end
    m   = tx_msgs.pop_front();
    got = 1'b1;
  endtask

  task automatic expect_tx(input bytes_t want, input string what, input int unsigned limit = 20000);
    bytes_t got;
    bit ok;
    get_tx(got, ok, limit);
    if (!ok) begin
      fail($sformatf("%s: no message sent, expected %s", what, hex(want)));
      return;
    end
    if (got != want) fail($sformatf("%s: sent %s, expected %s", what, hex(got), hex(want)));
  endtask

  // Waits until the message in flight has had its done strobe.
  task automatic wait_tx_strobe();
    @(negedge clk);
    while (tx_in_flight) @(negedge clk);
  endtask

  // No byte transferred on the TX stream for the given cycles.
  task automatic expect_no_tx(input int unsigned cycles, input string what);
    int unsigned bytes = tx_bytes;
    repeat (cycles) @(negedge clk);
    if (tx_bytes != bytes || tx_msgs.size() != 0) begin
      fail($sformatf(
           "%s: %0d bytes sent (%0d whole messages)", what, tx_bytes - bytes, tx_msgs.size()));
      tx_msgs.delete();
    end
  endtask

  // Waits (at falling edges) until the sequencer is in the given state.
  task automatic wait_state(input int st, input string what, input int unsigned limit = 20000);
    int unsigned start = cycle;
    @(negedge clk);
    while (dut_state != 5'(st)) begin
      if (cycle - start > limit) begin
        fail($sformatf("%s: state %0d not reached (in %0d)", what, st, dut_state));
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic expect_status_bit(input int bit_index, input bit want, input string what);
    bit [31:0] st;
    rd(AdrStatus, st);
    if (st[bit_index] !== want)
      fail($sformatf("%s: STATUS[%0d] = %0b, expected %0b", what, bit_index, st[bit_index], want));
  endtask

  task automatic expect_no_sk(input string what);
    if (sk_valid !== 1'b0) fail($sformatf("%s: sk_valid_o high", what));
    if (sk !== '0) fail($sformatf("%s: sk_o not 0", what));
  endtask

  // Waits until STATUS shows IDLE with BUSY low, then checks CODE, REMOTE,
  // K zeroized (the ARM zeroizes K and the midstates at every END), no
  // session key after a failure, and the IRQ cause; clears the causes.
  task automatic wait_end(input int code, input string what, input int remote = -1,
                          input int unsigned limit = 40000);
    bit [31:0] st;
    int unsigned start = cycle;
    do begin
      rd(AdrStatus, st);
      if (cycle - start > limit) begin
        fail($sformatf("%s: not back in IDLE (STATUS 0x%08h)", what, st));
        return;
      end
    end while (st[0] !== 1'b0 || st[24:20] !== 5'd0);
    if (st[11:8] != 4'(code))
      fail($sformatf("%s: STATUS.CODE %0d, expected %0d", what, st[11:8], code));
    if (remote >= 0 && st[15:12] != 4'(remote))
      fail($sformatf("%s: STATUS.REMOTE %0d, expected %0d", what, st[15:12], remote));
    if (st[1] !== 1'b0) fail($sformatf("%s: STATUS.KEY_LOADED 1 after the END", what));
    if (st[4] !== 1'b1) fail($sformatf("%s: STATUS.ROLE 0", what));
    if (code != CodeOk) expect_no_sk(what);
    rd(AdrIrqStatus, last_irq_status);
    if (last_irq_status[1:0] != (code == CodeOk ? 2'b01 : 2'b10))
      fail($sformatf("%s: IRQ_STATUS 0x%0h after an END with code %0d", what, last_irq_status, code
           ));
    wr(AdrIrqStatus, 32'hF);
  endtask

  task automatic sk_take(input bit [255:0] want, input string what);
    int unsigned start = cycle;
    @(negedge clk);
    while (sk_valid !== 1'b1) begin
      if (cycle - start > 2000) begin
        fail($sformatf("%s: sk_valid_o not set", what));
        return;
      end
      @(negedge clk);
    end
    if (sk !== want) fail($sformatf("%s: sk_o %h, model %h", what, sk, want));
    expect_status_bit(2, 1'b1, {what, ": STATUS.SK_VALID"});
    @(negedge clk);
    sk_ack = 1'b1;
    @(negedge clk);
    sk_ack = 1'b0;
    @(negedge clk);
    if (sk_valid !== 1'b0 || sk !== '0)
      fail($sformatf("%s: session key not cleared by sk_ack_i", what));
  endtask

  // ------------------------------------------------------------ the processor
  // The arm's key database: ID_H to K.
  bit [255:0] db[bit [63:0]];
  bit [63:0] db_ids[$];

  task automatic db_add(input bit [63:0] idv, input bit [255:0] k);
    if (!db.exists(idv)) db_ids.push_back(idv);
    db[idv] = k;
  endtask

  function automatic bit [63:0] db_pick();
    return db_ids[$urandom_range(db_ids.size()-1)];
  endfunction

  // KEY[i] = bytes 4i..4i+3 of K (section 8), in a random order, some words
  // first written with another value and then rewritten; only the listed
  // words are written when words < 8.
  task automatic write_key(input bit [255:0] k, input int words = 8);
    int order[$];
    for (int i = 0; i < 8; i++) order.push_back(i);
    for (int i = 7; i > 0; i--) begin
      int j = $urandom_range(i);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int n = 0; n < words; n++) begin
      int i = order[n];
      if ($urandom_range(3) == 0) wr(AdrKey0 + 12'(4 * i), $urandom);
      wr(AdrKey0 + 12'(4 * i), k[255-32*i-:32]);
    end
  endtask

  // The key request: waits for irq_o (ID_RX enabled), checks the cause and
  // its timing after M2's last byte, clears it and reads ID_H.
  task automatic wait_key_request(input bit [63:0] want_id, input string what);
    int unsigned start = cycle;
    bit [31:0] v, lo, hi;
    @(negedge clk);
    while (irq !== 1'b1) begin
      if (cycle - start > 20000) begin
        fail($sformatf("%s: no key request interrupt", what));
        return;
      end
      @(negedge clk);
    end
    @(negedge clk);
    if (irq_rise_cycle - rx_last_cycle != 2)
      fail($sformatf(
           "%s: irq_o rose %0d cycles after M2's last byte, 2 expected",
           what,
           irq_rise_cycle - rx_last_cycle
           ));
    rd(AdrIrqStatus, v);
    if (v != IrqIdRx) fail($sformatf("%s: IRQ_STATUS 0x%0h at the key request", what, v));
    expect_status_bit(1, 1'b0, {what, ": KEY_LOADED in KEY_WAIT"});
    rd(AdrStatus, v);
    if (v[24:20] != 5'(StKeyWait)) fail($sformatf("%s: STATUS.STATE %0d", what, v[24:20]));
    wr(AdrIrqStatus, IrqIdRx);
    @(negedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq_o high after ID_RX cleared", what));
    rd(AdrIdHLo, lo);
    rd(AdrIdHHi, hi);
    if ({hi, lo} != want_id)
      fail($sformatf("%s: ID_H reads %h, M2 carried %h", what, {hi, lo}, want_id));
  endtask

  // Looks the head up: K and KEY_DONE, or ABORT for an unknown head.
  task automatic processor_serve(input bit [63:0] want_id, input string what);
    wait_key_request(want_id, what);
    if (db.exists(want_id)) begin
      write_key(db[want_id]);
      wr(AdrCtrl, CtrlKeyDone);
    end else begin
      wr(AdrCtrl, CtrlAbort);
    end
  endtask

  // START with R_A on the rng stream; M1 checked; four rng words taken.
  task automatic start_session(input bit [127:0] ra, input string what);
    int unsigned taken = rng_taken;
    push_nonce(ra);
    wr(AdrCtrl, CtrlStart);
    expect_tx(msg_m1(ra), {what, ": M1"});
    if (rng_taken != taken + 4)
      fail($sformatf("%s: %0d rng words taken for R_A", what, rng_taken - taken));
  endtask

  // A whole good session with the bench HEAD (ID idv, key head_k); checks
  // M1, M3, SK, the END.
  task automatic good_session(input bit [127:0] ra, input bit [127:0] rh, input bit [63:0] idv,
                              input bit [255:0] head_k, input string what);
    start_session(ra, what);
    send(head_m2(ra, rh, idv, head_k));
    processor_serve(idv, what);
    expect_tx(msg_m3(mac_of(D2, rh, ra, idv, head_k)), {what, ": M3"});
    wait_tx_strobe();
    sk_expected = 1'b1;
    send(msg_m4(CodeOk));
    sk_take(mac_of(D3, ra, rh, idv, head_k), what);
    sk_expected = 1'b0;
    wait_end(CodeOk, what);
    expect_end(CodeOk);
    sessions_ok++;
  endtask

  task automatic good_random(input string what);
    bit [63:0] idv = db_pick();
    good_session(rand128(), rand128(), idv, db[idv], what);
  endtask

  // A session whose M2 is the given one; it ends with code before M3 (with
  // the processor serving the key request when the M2 is well formed).
  task automatic bad_m2_session(input bit [127:0] ra, input bytes_t m2, input int code,
                                input string what, input bit serve = 1'b1, input int remote = -1);
    start_session(ra, what);
    send(m2);
    if (serve) begin
      bit [63:0] idv;
      for (int i = 0; i < 8; i++) idv[63-8*i-:8] = m2[1+i];
      processor_serve(idv, what);
    end
    wait_end(code, what, remote);
    expect_end(code);
    expect_no_tx(60, {what, ": after the END"});
  endtask

  // A session to M3; then the given M4; ends with code.
  task automatic bad_m4_session(input bytes_t m4, input int code, input string what,
                                input int remote = -1);
    bit [ 63:0] idv = db_pick();
    bit [127:0] ra = rand128();
    bit [127:0] rh = rand128();
    start_session(ra, what);
    send(head_m2(ra, rh, idv, db[idv]));
    processor_serve(idv, what);
    expect_tx(msg_m3(mac_of(D2, rh, ra, idv, db[idv])), {what, ": M3"});
    wait_tx_strobe();
    send(m4);
    wait_end(code, what, remote);
    expect_end(code);
    expect_no_tx(60, {what, ": after the END"});
  endtask

  // PROVISION: P1 checked; then the given answer.
  task automatic provision_answer(input bytes_t answer, input int code, input string what,
                                  input int remote = -1);
    wr(AdrCtrl, CtrlProvision);
    expect_tx({TProvReq}, {what, ": P1"});
    wait_tx_strobe();
    send(answer);
    wait_end(code, what, remote);
    expect_end(code, code == CodeOk);
  endtask

  task automatic expect_prov_k(input bit [255:0] k, input string what);
    for (int i = 0; i < 8; i++)
      expect_rd(AdrProvK0 + 12'(4 * i), k[255-32*i-:32], $sformatf("%s: PROV_K[%0d]", what, i));
  endtask

  // A fast counting failure: START with no rng data and RNG_TIMEOUT small.
  task automatic fast_failure(input string what);
    @(negedge clk);
    rng_stall = 1'b1;
    wr(AdrCtrl, CtrlStart);
    wait_end(CodeTimeoutRng, what);
    expect_end(CodeTimeoutRng);
    rng_q.delete();
    rng_stall = 1'b0;
  endtask

  // Section 7.6: after a cut, the message completed to 256 bytes: the k
  // bytes taken before the cut and the byte held in the cut cycle as built,
  // then 0x00 filler.
  task automatic expect_cut(input bytes_t msg, input int k, input string what);
    bytes_t c;
    int unsigned start = cycle;
    @(negedge clk);
    while (tx_cuts.size() == 0 && cycle - start < 2000) @(negedge clk);
    if (tx_cuts.size() == 0) begin
      fail($sformatf("%s: no 256-byte completion of the cut message", what));
      return;
    end
    c = tx_cuts.pop_front();
    for (int i = 0; i < 256; i++) begin
      byte unsigned want = i <= k ? msg[i] : 8'h00;
      if (c[i] !== want) begin
        fail($sformatf(
             "%s: byte %0d of the cut message 0x%02h, expected 0x%02h", what, i, c[i], want));
        break;
      end
    end
  endtask

  // ------------------------------------------------------------ set-up
  task automatic bench_reset_now();
    rst_n = 1'b0;
    rx_queue.delete();
    tx_msgs.delete();
    tx_status_q.delete();
    rng_q.delete();
    tx_hold_done = 1'b0;
    tx_stall_at = -1;
    rx_hold_at = -1;
    rng_stall = 1'b0;
    alarm = 1'b0;
    selftest_fail = 1'b0;
    sk_ack = 1'b0;
    sk_expected = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    exp_ok = 0;
    exp_fail = 0;
    exp_consec = 0;
    exp_lock_count = 0;
    exp_prov = 0;
    exp_lock_left = 0;
    fail_limit = 3;
    lock_shift_max = 6;
    lock_base = 256;
    repeat (2) @(negedge clk);
  endtask

  task automatic bench_reset();
    @(negedge clk);
    bench_reset_now();
  endtask

  task automatic setup_arm(input bit [31:0] msg_timeout = 32'd20000);
    wr(AdrMsgTimeout, msg_timeout);
    wr(AdrRngTimeout, 32'd5000);
    wr(AdrKeyTimeout, 32'd50000);
    wr(AdrIrqEnable, 32'hF);
  endtask

  task automatic set_lock_cfg(input int unsigned limit, input int unsigned shift,
                              input int unsigned base);
    fail_limit = limit;
    lock_shift_max = shift;
    lock_base = base;
    wr(AdrLockCfg, {16'(base), 4'h0, 4'(shift), 8'(limit)});
  endtask

  // Reset values of section 14 and 11.2.
  task automatic check_reset_values(input string what);
    bit [31:0] v;
    expect_rd(AdrId, 32'h4155_0100, {what, ": ID"});
    expect_rd(AdrParam, 32'h0000_0101, {what, ": PARAM (ROLE 1, version 1)"});
    expect_rd(AdrStatus, 32'h0000_0010, {what, ": STATUS (ROLE 1, IDLE)"});
    expect_rd(AdrCtrl, 32'h0, {what, ": CTRL reads 0"});
    expect_rd(AdrIrqStatus, 32'h0, {what, ": IRQ_STATUS"});
    expect_rd(AdrIrqEnable, 32'h0, {what, ": IRQ_ENABLE"});
    expect_rd(AdrConfig, 32'h0, {what, ": CONFIG"});
    expect_rd(AdrMsgTimeout, 32'h0010_0000, {what, ": MSG_TIMEOUT"});
    expect_rd(AdrRngTimeout, 32'h0000_1000, {what, ": RNG_TIMEOUT"});
    expect_rd(AdrKeyTimeout, 32'h0100_0000, {what, ": KEY_TIMEOUT"});
    expect_rd(AdrLockCfg, 32'h0100_0603, {what, ": LOCK_CFG"});
    expect_rd(AdrLockLeft, 32'h0, {what, ": LOCK_LEFT"});
    expect_rd(AdrIdHLo, 32'h0, {what, ": ID_H_LO"});
    expect_rd(AdrIdHHi, 32'h0, {what, ": ID_H_HI"});
    expect_prov_k('0, what);
    check_counters(what);
    if (irq !== 1'b0) fail({what, ": irq_o high"});
    if (lnk_tx_valid !== 1'b0) fail({what, ": lnk_tx_valid_o high"});
    if (rng_ready !== 1'b0) fail({what, ": rng_ready_o high"});
    if (lnk_rx_ready !== 1'b1) fail({what, ": lnk_rx_ready_o low in IDLE"});
    expect_no_sk(what);
  endtask

  // ------------------------------------------------------------ tests
  // Reset values, read-back, the ERR cases of section 11.3, an ERR having no
  // effect, messages in IDLE taken and dropped.
  task automatic test_regs();
    bit [11:0] holes[8] = '{12'h008, 12'h00C, 12'h054, 12'h07C, 12'h0C0, 12'h100, 12'h800, 12'hFFC};
    bit [31:0] v;
    bit [127:0] ra;
    bit [63:0] idv;
    check_reset_values("after reset");
    // Read-back of the RW registers.
    wr(AdrIrqEnable, 32'hF);
    expect_rd(AdrIrqEnable, 32'hF, "IRQ_ENABLE read-back");
    wr(AdrIrqEnable, 32'h0);
    wr(AdrConfig, 32'h1);
    expect_rd(AdrConfig, 32'h1, "CONFIG read-back");
    wr(AdrConfig, 32'h0);
    wr(AdrMsgTimeout, 32'h1234_5678);
    expect_rd(AdrMsgTimeout, 32'h1234_5678, "MSG_TIMEOUT read-back");
    wr(AdrRngTimeout, 32'h0000_0077);
    expect_rd(AdrRngTimeout, 32'h0000_0077, "RNG_TIMEOUT read-back");
    wr(AdrKeyTimeout, 32'h0abc_def0);
    expect_rd(AdrKeyTimeout, 32'h0abc_def0, "KEY_TIMEOUT read-back");
    wr(AdrLockCfg, 32'h0042_0905);
    expect_rd(AdrLockCfg, 32'h0042_0905, "LOCK_CFG read-back");
    // ERR cases in IDLE.
    for (int i = 0; i < 8; i++)
      expect_err(1'b0, AdrKey0 + 12'(4 * i), 32'h0, 4'hF, $sformatf("read of KEY[%0d]", i));
    for (int i = 0; i < 8; i++)
      expect_err(1'b1, AdrKey0 + 12'(4 * i), $urandom, 4'hF, $sformatf(
                 "KEY[%0d] write outside KEY_WAIT", i));
    expect_err(1'b1, AdrCtrl, CtrlKeyDone, 4'hF, "KEY_DONE outside KEY_WAIT");
    expect_err(1'b1, AdrCtrl, CtrlStart | CtrlProvision, 4'hF, "START and PROVISION together");
    expect_err(1'b1, AdrIrqEnable, 32'hF, 4'h1, "sub-word write (sel 0001)");
    expect_err(1'b1, AdrCtrl, CtrlStart, 4'h7, "sub-word write of CTRL (sel 0111)");
    expect_err(1'b1, AdrMsgTimeout, 32'h10, 4'hE, "sub-word write (sel 1110)");
    expect_err(1'b1, AdrStatus, 32'h1, 4'hF, "write to STATUS");
    expect_err(1'b1, AdrId, 32'h1, 4'hF, "write to ID");
    expect_err(1'b1, AdrParam, 32'h0, 4'hF, "write to PARAM");
    expect_err(1'b1, AdrLockLeft, 32'h1, 4'hF, "write to LOCK_LEFT");
    expect_err(1'b1, AdrIdHLo, 32'h1, 4'hF, "write to ID_H_LO");
    expect_err(1'b1, AdrOkCount, 32'h1, 4'hF, "write to OK_COUNT");
    expect_err(1'b1, AdrConsec, 32'h1, 4'hF, "write to CONSEC");
    expect_err(1'b1, AdrProvK0, 32'h1, 4'hF, "write to PROV_K[0]");
    expect_err(1'b1, AdrProvK0 + 12'h1C, 32'h1, 4'hF, "write to PROV_K[7]");
    expect_err(1'b1, AdrMsgTimeout, 32'h0, 4'hF, "MSG_TIMEOUT 0");
    expect_err(1'b1, AdrRngTimeout, 32'h0, 4'hF, "RNG_TIMEOUT 0");
    expect_err(1'b1, AdrKeyTimeout, 32'h0, 4'hF, "KEY_TIMEOUT 0");
    expect_err(1'b1, AdrLockCfg, 32'h0100_0600, 4'hF, "FAIL_LIMIT 0");
    expect_err(1'b1, AdrLockCfg, 32'h0000_0603, 4'hF, "LOCK_BASE 0");
    foreach (holes[i]) begin
      bit [11:0] a = holes[i];
      expect_err(1'b0, a, 32'h0, 4'hF, $sformatf("unmapped read 0x%03h", a));
      expect_err(1'b1, a, 32'h1, 4'hF, $sformatf("unmapped write 0x%03h", a));
    end
    // Bits [1:0] of the address are ignored.
    expect_rd(AdrId + 12'h3, 32'h4155_0100, "ID at byte address 0x003");
    // The refused writes changed nothing.
    expect_rd(AdrMsgTimeout, 32'h1234_5678, "MSG_TIMEOUT after refused writes");
    expect_rd(AdrRngTimeout, 32'h0000_0077, "RNG_TIMEOUT after a refused write");
    expect_rd(AdrKeyTimeout, 32'h0abc_def0, "KEY_TIMEOUT after a refused write");
    expect_rd(AdrLockCfg, 32'h0042_0905, "LOCK_CFG after refused writes");
    expect_rd(AdrIrqEnable, 32'h0, "IRQ_ENABLE after a refused sub-word write");
    expect_rd(AdrStatus, 32'h0000_0010, "STATUS after refused CTRL writes");
    check_counters("after the ERR cases");
    setup_arm();
    set_lock_cfg(3, 6, 256);
    // Busy: START, PROVISION and the configuration writes are refused; the
    // second of two back-to-back STARTs is refused (a START pending).
    @(negedge clk);
    rng_stall = 1'b1;
    begin
      bit [31:0] rdata;
      bit err;
      wb_access_now(1'b1, AdrCtrl, CtrlStart, 4'hF, rdata, err);
      if (err) fail("START refused in IDLE");
      wb_access_now(1'b1, AdrCtrl, CtrlStart, 4'hF, rdata, err);
      if (!err) fail("START in the cycle after a START: no ERR");
    end
    expect_status_bit(0, 1'b1, "BUSY in RNG");
    expect_err(1'b1, AdrCtrl, CtrlStart, 4'hF, "START while busy");
    expect_err(1'b1, AdrCtrl, CtrlProvision, 4'hF, "PROVISION while busy");
    expect_err(1'b1, AdrCtrl, CtrlKeyDone, 4'hF, "KEY_DONE in RNG");
    expect_err(1'b1, AdrKey0, 32'h1, 4'hF, "KEY write in RNG");
    expect_err(1'b1, AdrConfig, 32'h1, 4'hF, "CONFIG write while busy");
    expect_err(1'b1, AdrMsgTimeout, 32'h100, 4'hF, "MSG_TIMEOUT write while busy");
    expect_err(1'b1, AdrRngTimeout, 32'h100, 4'hF, "RNG_TIMEOUT write while busy");
    expect_err(1'b1, AdrKeyTimeout, 32'h100, 4'hF, "KEY_TIMEOUT write while busy");
    expect_err(1'b1, AdrLockCfg, 32'h0100_0603, 4'hF, "LOCK_CFG write while busy");
    rd(AdrStatus, v);
    if (v[24:20] != 5'(StRng)) fail($sformatf("STATE %0d, RNG expected", v[24:20]));
    expect_rd(AdrMsgTimeout, 32'd20000, "MSG_TIMEOUT kept");
    wr(AdrIrqEnable, 32'hF);
    wr(AdrCtrl, CtrlAbort);
    wait_end(CodeAbort, "abort of the busy session");
    expect_end(CodeAbort);
    rng_stall = 1'b0;
    rng_q.delete();
    // KEY_WAIT: KEY reads and sub-word KEY writes refused; START refused.
    db_add({$urandom, $urandom}, rand256());
    idv = db_ids[0];
    ra  = rand128();
    begin
      bit [127:0] rh = rand128();
      start_session(ra, "KEY_WAIT ERR cases");
      send(head_m2(ra, rh, idv, db[idv]));
      wait_key_request(idv, "KEY_WAIT ERR cases");
      expect_err(1'b0, AdrKey0, 32'h0, 4'hF, "read of KEY[0] in KEY_WAIT");
      expect_err(1'b0, AdrKey0 + 12'h1C, 32'h0, 4'hF, "read of KEY[7] in KEY_WAIT");
      expect_err(1'b1, AdrKey0, 32'h0, 4'h3, "sub-word KEY write in KEY_WAIT");
      expect_err(1'b1, AdrCtrl, CtrlStart, 4'hF, "START in KEY_WAIT");
      expect_err(1'b1, AdrCtrl, CtrlKeyDone | CtrlStart, 4'hF, "KEY_DONE with START");
      write_key(db[idv]);
      wr(AdrCtrl, CtrlKeyDone);
      expect_err(1'b1, AdrCtrl, CtrlKeyDone, 4'hF, "second KEY_DONE (MID)");
      expect_err(1'b1, AdrKey0, 32'h0, 4'hF, "KEY write after KEY_DONE");
      expect_tx(msg_m3(mac_of(D2, rh, ra, idv, db[idv])), "KEY_WAIT ERR cases: M3");
      wait_tx_strobe();
      sk_expected = 1'b1;
      send(msg_m4(0));
      sk_take(mac_of(D3, ra, rh, idv, db[idv]), "KEY_WAIT ERR cases");
      sk_expected = 1'b0;
      wait_end(CodeOk, "KEY_WAIT ERR cases");
      expect_end(CodeOk);
    end
    // ABORT in IDLE: no END, nothing counted.
    wr(AdrCtrl, CtrlAbort);
    repeat (4) @(negedge clk);
    expect_rd(AdrIrqStatus, 32'h0, "ABORT in IDLE: no IRQ cause");
    check_counters("ABORT in IDLE");
    // Messages in IDLE are taken and dropped: nothing sent, nothing counted.
    send(head_m2(rand128(), rand128(), 64'h1111_2222_3333_4444, db[idv]));
    send(msg_m4(0));
    send({TProvKey});
    wait_taken_all("stray messages in IDLE");
    expect_no_tx(100, "stray messages in IDLE");
    expect_rd(AdrStatus, {8'h0, 4'h0, 4'h0, 4'h0, 4'(CodeOk), 8'h10}, "STATUS after strays");
    expect_rd(AdrIrqStatus, 32'h0, "IRQ_STATUS after strays");
    expect_rd(AdrIdHLo, idv[31:0], "ID_H_LO kept (a stray M2 is dropped)");
    check_counters("stray messages in IDLE");
    good_random("good after the register checks");
    check_counters("registers");
  endtask

  task automatic wait_taken_all(input string what);
    int unsigned start = cycle;
    @(negedge clk);
    while ((rx_queue.size() != 0 || rx_active) && cycle - start < 20000) @(negedge clk);
    if (rx_queue.size() != 0 || rx_active) fail({what, ": messages not taken"});
    repeat (4) @(negedge clk);
  endtask

  // The worked example of section 6.4 typed in, then random sessions over
  // several heads (IDs and keys), random link delays, a session key left in
  // the port cleared at the next START.
  task automatic test_good(input int count);
    bytes_t want;
    bit [127:0] ra = 128'h00112233445566778899aabbccddeeff;
    bit [127:0] rh = 128'h0f1e2d3c4b5a69788796a5b4c3d2e1f0;
    bit [63:0] idv = 64'h0123456789abcdef;
    bit [255:0] k = 256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f;
    setup_arm();
    db_add(idv, k);
    push_nonce(ra);
    wr(AdrCtrl, CtrlStart);
    want = {TChal, vec_bytes(256'(ra), 16)};
    expect_tx(want, "worked example M1");
    wait_tx_strobe();
    want = {
      TResp,
      vec_bytes(256'(idv), 8),
      vec_bytes(256'(rh), 16),
      vec_bytes(256'h377d0e225e805bc2149f061d5894f91ba80745ace63892df8add228fbd57e55e, 32)
    };
    if (want != head_m2(ra, rh, idv, k)) fail("model: worked example M2 differs");
    send(want);
    wait_key_request(idv, "worked example");
    // KEY[0] = 0x00010203 ... KEY[7] = 0x1c1d1e1f (section 6.4).
    for (int i = 0; i < 8; i++)
      wr(AdrKey0 + 12'(4 * i), {8'(4 * i), 8'(4 * i + 1), 8'(4 * i + 2), 8'(4 * i + 3)});
    wr(AdrCtrl, CtrlKeyDone);
    want = {
      TConf, vec_bytes(256'h304ba0b103f198e2993cd7636312560f81bd9481a3875e6ace355a31e471f4da, 32)
    };
    expect_tx(want, "worked example M3");
    wait_tx_strobe();
    sk_expected = 1'b1;
    send(msg_m4(0));
    sk_take(256'h13c8b40109aff991f2005a53e2e58ce7fb5d3535df1dd726aecd194ad4606fd7,
            "worked example SK");
    sk_expected = 1'b0;
    wait_end(CodeOk, "worked example");
    expect_end(CodeOk);
    sessions_ok++;
    check_counters("worked example");
    expect_rd(AdrIdHLo, 32'h89abcdef, "worked example ID_H_LO");
    expect_rd(AdrIdHHi, 32'h01234567, "worked example ID_H_HI");
    // Several heads.
    for (int i = 0; i < 4; i++) db_add({$urandom, $urandom}, rand256());
    for (int i = 0; i < count; i++) begin
      tx_done_delay = $urandom_range(0, 60);
      good_random($sformatf("session %0d", i));
    end
    check_counters("after the sessions");
    // A session key not taken is held, then cleared by the next START.
    begin
      bit [63:0] hid = db_pick();
      ra = rand128();
      rh = rand128();
      start_session(ra, "session with SK left");
      send(head_m2(ra, rh, hid, db[hid]));
      processor_serve(hid, "session with SK left");
      expect_tx(msg_m3(mac_of(D2, rh, ra, hid, db[hid])), "session with SK left: M3");
      wait_tx_strobe();
      sk_expected = 1'b1;
      send(msg_m4(0));
      wait_end(CodeOk, "session with SK left");
      expect_end(CodeOk);
      sk_expected = 1'b0;
      if (sk_valid !== 1'b1 || sk !== mac_of(D3, ra, rh, hid, db[hid]))
        fail("SK not held until taken, or not the model's");
      repeat (200) @(negedge clk);
      if (sk_valid !== 1'b1) fail("SK not held");
      push_nonce(rand128());
      wr(AdrCtrl, CtrlStart);
      repeat (2) @(negedge clk);
      expect_no_sk("the next START clears the session key port");
      wr(AdrCtrl, CtrlAbort);
      wait_end(CodeAbort, "abort after the START");
      expect_end(CodeAbort);
      tx_msgs.delete();
      wait_tx_strobe();
    end
    good_random("last session");
    check_counters("good");
  endtask

  // The key request interrupt, the processor's KEY words, KEY_DONE; polling
  // with the interrupt disabled; an unknown head (ABORT); a partial key
  // write after a session (K zeroized at every END); KEY_TIMEOUT.
  task automatic test_keyreq(input int count);
    bit [127:0] ra, rh;
    bit [ 63:0] idv;
    bit [255:0] k;
    int unsigned start, took;
    bit [31:0] v;
    setup_arm();
    set_lock_cfg(100, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    for (int i = 0; i < count; i++) good_random($sformatf("key request %0d", i));
    // The cause with irq_o disabled: the processor polls IRQ_STATUS.
    wr(AdrIrqEnable, 32'h3);
    idv = db_pick();
    ra  = rand128();
    rh  = rand128();
    start_session(ra, "polled key request");
    send(head_m2(ra, rh, idv, db[idv]));
    start = cycle;
    do rd(AdrIrqStatus, v); while (v[2] !== 1'b1 && cycle - start < 5000);
    if (v[2] !== 1'b1) fail("ID_RX not set with the interrupt disabled");
    if (irq !== 1'b0) fail("irq_o high with ID_RX disabled");
    expect_rd(AdrIdHLo, idv[31:0], "polled key request: ID_H_LO");
    expect_rd(AdrIdHHi, idv[63:32], "polled key request: ID_H_HI");
    wr(AdrIrqStatus, IrqIdRx);
    write_key(db[idv]);
    wr(AdrCtrl, CtrlKeyDone);
    expect_tx(msg_m3(mac_of(D2, rh, ra, idv, db[idv])), "polled key request: M3");
    wait_tx_strobe();
    sk_expected = 1'b1;
    send(msg_m4(0));
    sk_take(mac_of(D3, ra, rh, idv, db[idv]), "polled key request");
    sk_expected = 1'b0;
    wait_end(CodeOk, "polled key request");
    expect_end(CodeOk);
    wr(AdrIrqEnable, 32'hF);
    // Unknown head: the processor aborts.
    bad_m2_session(rand128(), head_m2(rand128(), rand128(), 64'hdead_0000_beef_0001, rand256()),
                   CodeAbort, "unknown head");
    // K zeroized at the END: the next session's processor writes only KEY[0..6]
    // (the bench HEAD holds K with bytes 28..31 zero, so the session is good
    // only if the word left unwritten is 0, not the last session's).
    k = rand256();
    k[31:0] = 32'h0;
    idv = {$urandom, $urandom};
    ra = rand128();
    rh = rand128();
    begin
      bit [63:0] hid = db_pick();
      good_session(rand128(), rand128(), hid, db[hid], "a session with all eight words");
    end
    start_session(ra, "partial key write");
    send(head_m2(ra, rh, idv, k));
    wait_key_request(idv, "partial key write");
    for (int i = 0; i < 7; i++) wr(AdrKey0 + 12'(4 * i), k[255-32*i-:32]);
    wr(AdrCtrl, CtrlKeyDone);
    expect_tx(msg_m3(mac_of(D2, rh, ra, idv, k)), "partial key write: M3 with KEY[7] = 0");
    wait_tx_strobe();
    sk_expected = 1'b1;
    send(msg_m4(0));
    sk_take(mac_of(D3, ra, rh, idv, k), "partial key write");
    sk_expected = 1'b0;
    wait_end(CodeOk, "partial key write");
    expect_end(CodeOk);
    // KEY_TIMEOUT: no KEY_DONE (three words written).
    wr(AdrKeyTimeout, 32'd1500);
    idv = db_pick();
    ra  = rand128();
    start_session(ra, "key timeout");
    send(head_m2(ra, rand128(), idv, db[idv]));
    wait_key_request(idv, "key timeout");
    start = rx_last_cycle;
    for (int i = 0; i < 3; i++) wr(AdrKey0 + 12'(4 * i), db[idv][255-32*i-:32]);
    while (irq !== 1'b1 && cycle - start < 5000) @(negedge clk);
    @(negedge clk);
    took = irq_rise_cycle - start;
    if (took < 1500 || took > 1500 + 8)
      fail($sformatf("KEY_TIMEOUT 1500 ended %0d cycles after M2's last byte", took));
    $display("key timeout: END %0d cycles after M2's last byte (KEY_TIMEOUT 1500)", took);
    wait_end(CodeTimeoutKey, "key timeout");
    expect_end(CodeTimeoutKey);
    expect_no_tx(100, "key timeout");
    expect_err(1'b1, AdrKey0, 32'h1, 4'hF, "KEY write after the key timeout");
    expect_err(1'b1, AdrCtrl, CtrlKeyDone, 4'hF, "KEY_DONE after the key timeout");
    check_counters("key requests");
    good_random("good after the key timeout");
    check_counters("key requests, then good");
  endtask

  // Counterfeit head: M2 from a head with a wrong K (and T_A or SK of the
  // right K reflected as T_H): MAC, nothing sent, no session key.
  task automatic test_counterfeit(input int count);
    setup_arm();
    set_lock_cfg(100, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    for (int i = 0; i < count; i++) begin
      bit [ 63:0] idv = db_pick();
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      bit [255:0] other;
      bad_m2_session(ra, head_m2(ra, rh, idv, rand256()), CodeMac, $sformatf(
                     "counterfeit head %0d", i));
      // K of another head in the database.
      ra = rand128();
      other = db[db_ids[(i+1)%db_ids.size()]];
      if (other == db[idv]) other ^= 256'h1;
      bad_m2_session(ra, head_m2(ra, rh, idv, other), CodeMac, $sformatf(
                     "head with another head's key %0d", i));
      ra = rand128();
      rh = rand128();
      bad_m2_session(ra, msg_m2(idv, rh, mac_of(D2, rh, ra, idv, db[idv])), CodeMac, $sformatf(
                     "T_A reflected as T_H %0d", i));
      ra = rand128();
      bad_m2_session(ra, msg_m2(idv, rh, mac_of(D3, ra, rh, idv, db[idv])), CodeMac, $sformatf(
                     "SK as T_H %0d", i));
      check_counters($sformatf("counterfeit %0d", i));
      good_random($sformatf("good after counterfeit %0d", i));
    end
    check_counters("counterfeit");
  endtask

  // M2 recorded from an earlier session, replayed to a new R_A.
  task automatic test_replay(input int count);
    setup_arm();
    set_lock_cfg(100, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    for (int i = 0; i < count; i++) begin
      bit [63:0] idv = db_pick();
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      bytes_t old_m2 = head_m2(ra, rh, idv, db[idv]);
      good_session(ra, rh, idv, db[idv], $sformatf("recorded session %0d", i));
      bad_m2_session(rand128(), old_m2, CodeMac, $sformatf("replayed M2 %0d", i));
      // The same R_A again from the rng would accept it: the block relies on
      // the rng for freshness (section 4); with any other R_A it is refused.
      bad_m2_session(ra ^ 128'h1, old_m2, CodeMac, $sformatf("replayed M2, R_A one bit off %0d", i
                     ));
      good_random($sformatf("good after replay %0d", i));
      check_counters($sformatf("replay %0d", i));
    end
  endtask

  // One bit flipped in each byte of M2 (type, ID_H, R_H, T_H), the link's CRC
  // being recomputed; a tampered ID_H is looked up by the processor, which
  // holds the same K for it (so that only the MAC can refuse it).
  task automatic test_tamper(input int count);
    setup_arm();
    set_lock_cfg(200, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    for (int pos = 0; pos < 57 + count; pos++) begin
      bit [63:0] idv = db_pick();
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      bytes_t m2 = head_m2(ra, rh, idv, db[idv]);
      int p = pos < 57 ? pos : $urandom_range(56);
      string field = p == 0 ? "type" : p <= 8 ? "ID_H" : p <= 24 ? "R_H" : "T_H";
      m2[p] ^= 8'(1 << $urandom_range(7));
      if (pos >= 57) m2[$urandom_range(1, 56)] ^= 8'($urandom_range(1, 255));
      if (p == 0) begin
        bad_m2_session(ra, m2, CodeFormat, $sformatf("tampered M2 type 0x%02h", m2[0]), 1'b0);
      end else begin
        bit [63:0] got_id;
        for (int i = 0; i < 8; i++) got_id[63-8*i-:8] = m2[1+i];
        if (got_id != idv) db_add(got_id, db[idv]);
        bad_m2_session(ra, m2, CodeMac, $sformatf("tampered M2 byte %0d (%s)", p, field));
      end
      if (pos % 8 == 7) good_random($sformatf("good after tamper %0d", pos));
    end
    check_counters("tamper");
  endtask

  // Truncated, long and wrong-type M2 and M4; RESULT in place of M2.
  task automatic test_format();
    bytes_t m;
    bit [63:0] idv;
    bit [127:0] ra, rh;
    setup_arm();
    set_lock_cfg(200, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    idv = db_pick();
    ra  = rand128();
    m   = head_m2(ra, rand128(), idv, db[idv]);
    m.pop_back();
    bad_m2_session(ra, m, CodeFormat, "truncated M2 (56 bytes)", 1'b0);
    ra = rand128();
    m  = head_m2(ra, rand128(), idv, db[idv]);
    void'(m.pop_front());
    bad_m2_session(ra, m, CodeFormat, "M2 without its type byte", 1'b0);
    ra = rand128();
    m  = head_m2(ra, rand128(), idv, db[idv]);
    m.push_back(8'h00);
    bad_m2_session(ra, m, CodeFormat, "long M2 (58 bytes)", 1'b0);
    ra = rand128();
    m  = head_m2(ra, rand128(), idv, db[idv]);
    for (int i = 0; i < 8; i++) m.push_back(8'($urandom));
    bad_m2_session(ra, m, CodeFormat, "long M2 (65 bytes)", 1'b0);
    ra = rand128();
    m = head_m2(ra, rand128(), idv, db[idv]);
    m[0] = TConf;
    bad_m2_session(ra, m, CodeFormat, "M2 with type 0x13", 1'b0);
    ra = rand128();
    m = head_m2(ra, rand128(), idv, db[idv]);
    m[0] = TProvKey;
    bad_m2_session(ra, m, CodeFormat, "M2 with type 0x22", 1'b0);
    ra = rand128();
    bad_m2_session(ra, msg_m1(ra), CodeFormat, "M1 echoed as M2", 1'b0);
    bad_m2_session(rand128(), msg_p2(idv, db[idv]), CodeFormat, "P2 in place of M2", 1'b0);
    bad_m2_session(rand128(), msg_m4(0), CodeFormat, "RESULT(0) in place of M2", 1'b0);
    bad_m2_session(rand128(), {TResult}, CodeFormat, "1-byte RESULT in place of M2", 1'b0);
    bad_m2_session(rand128(), {TResult, 8'd8, 8'd0}, CodeFormat, "3-byte RESULT in place of M2",
                   1'b0);
    bad_m2_session(rand128(), {TResp}, CodeFormat, "1-byte M2", 1'b0);
    check_counters("M2 format");
    // M4.
    m = msg_m4(0);
    m.pop_back();
    bad_m4_session(m, CodeFormat, "truncated M4 (1 byte)");
    m = msg_m4(0);
    m.push_back(8'h00);
    bad_m4_session(m, CodeFormat, "long M4 (3 bytes)");
    m = msg_m4(0);
    m[0] = TResp;
    bad_m4_session(m, CodeFormat, "M4 with type 0x12");
    m = msg_m4(0);
    m[0] = TConf;
    bad_m4_session(m, CodeFormat, "M4 with type 0x13");
    ra = rand128();
    bad_m4_session(head_m2(ra, rand128(), idv, db[idv]), CodeFormat, "M2 in place of M4");
    check_counters("M4 format");
    good_random("good after the format cases");
    check_counters("format, then good");
  endtask

  // RESULT with a code not 0: in place of M2 and as M4 (REFUSED, REMOTE).
  task automatic test_refused();
    bit [63:0] idv;
    int codes[$] = {1, 2, 3, 4, 5, 7, 8, 9, 10, 11, 12, 13, 15};
    setup_arm();
    set_lock_cfg(200, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    foreach (codes[i]) begin
      bad_m4_session(msg_m4(codes[i]), CodeRefused, $sformatf("M4 refused with %0d", codes[i]),
                     codes[i]);
      if (codes[i] inside {7, 8, 9, 10, 2})
        bad_m2_session(rand128(), msg_m4(codes[i]), CodeRefused, $sformatf(
                       "RESULT(%0d) in place of M2", codes[i]), 1'b0, codes[i]);
    end
    // A code byte above 15: REFUSED with its bits 3:0 (section 5).
    bad_m4_session({TResult, 8'h10}, CodeRefused, "M4 code byte 0x10", 0);
    bad_m4_session({TResult, 8'hF7}, CodeRefused, "M4 code byte 0xf7", 7);
    bad_m2_session(rand128(), {TResult, 8'h8B}, CodeRefused, "RESULT 0x8b in place of M2", 1'b0,
                   11);
    check_counters("refused");
    // STATUS.REMOTE is cleared at the next START.
    good_random("good after the refusals");
    expect_rd(AdrStatus, 32'h0000_0010, "STATUS after a good session: REMOTE 0");
    check_counters("refused, then good");
  endtask

  // RNG_TIMEOUT in RNG, MSG_TIMEOUT in TX, TX_WAIT (M1, M3) and RX (M2, M4),
  // with the END's cycle after the step's entry.
  task automatic test_timeout();
    int unsigned start, took;
    bit [63:0] idv;
    bit [127:0] ra, rh;
    setup_arm(32'd3000);
    set_lock_cfg(200, 6, 256);
    wr(AdrRngTimeout, 32'd200);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    // RNG: two words of R_A, then nothing.
    push_nonce(rand128(), 2);
    wr(AdrCtrl, CtrlStart);
    start = cycle;
    while (irq !== 1'b1 && cycle - start < 5000) @(negedge clk);
    @(negedge clk);
    took = irq_rise_cycle - start;
    if (took < 200 || took > 200 + 8)
      fail($sformatf("RNG_TIMEOUT 200 ended %0d cycles after the START", took));
    $display("rng timeout: END %0d cycles after the START write (RNG_TIMEOUT 200)", took);
    wait_end(CodeTimeoutRng, "rng timeout");
    expect_end(CodeTimeoutRng);
    expect_no_tx(100, "rng timeout");
    // TX: the link never ready.
    @(negedge clk);
    tx_stall_at = 0;
    push_nonce(rand128());
    wr(AdrCtrl, CtrlStart);
    wait_state(StTx, "timeout in TX");
    start = cycle;
    wait_end(CodeTimeoutMsg, "timeout in TX", -1, 10000);
    took = irq_rise_cycle - start;
    if (took < 3000 - 4 || took > 3000 + 8)
      fail($sformatf("TX timeout %0d cycles after TX was entered (MSG_TIMEOUT 3000)", took));
    expect_end(CodeTimeoutMsg);
    tx_stall_at = -1;
    expect_no_tx(100, "timeout in TX");
    // TX_WAIT: no strobe for M1.
    @(negedge clk);
    tx_hold_done = 1'b1;
    ra = rand128();
    start_session(ra, "timeout in TX_WAIT (M1)");
    wait_end(CodeTimeoutMsg, "timeout in TX_WAIT (M1)", -1, 10000);
    expect_end(CodeTimeoutMsg);
    // The late strobe comes in IDLE and is ignored.
    @(negedge clk);
    tx_hold_done = 1'b0;
    wait_tx_strobe();
    repeat (50) @(negedge clk);
    expect_rd(AdrStatus, {12'h0, 4'h0, 4'h0, 4'(CodeTimeoutMsg), 8'h10}, "late strobe in IDLE");
    // RX: no M2.
    ra = rand128();
    start_session(ra, "timeout in RX (M2)");
    wait_tx_strobe();
    start = tx_done_cycle;
    while (irq !== 1'b1 && cycle - start < 10000) @(negedge clk);
    @(negedge clk);
    took = irq_rise_cycle - start;
    if (took < 3000 || took > 3000 + 8)
      fail($sformatf("RX timeout %0d cycles after the M1 strobe (MSG_TIMEOUT 3000)", took));
    $display("timeout in RX: END %0d cycles after the M1 strobe", took);
    wait_end(CodeTimeoutMsg, "timeout in RX (M2)");
    expect_end(CodeTimeoutMsg);
    // A late M2 arrives in IDLE and is dropped.
    idv = db_pick();
    send(head_m2(ra, rand128(), idv, db[idv]));
    wait_taken_all("late M2");
    expect_no_tx(100, "late M2 in IDLE");
    expect_rd(AdrIrqStatus, 32'h0, "late M2 in IDLE: no key request");
    // TX_WAIT (M3) and RX (M4).
    for (int which = 0; which < 2; which++) begin
      string what = which == 0 ? "timeout in TX_WAIT (M3)" : "timeout in RX (M4)";
      idv = db_pick();
      ra  = rand128();
      rh  = rand128();
      start_session(ra, what);
      send(head_m2(ra, rh, idv, db[idv]));
      wait_tx_strobe();
      if (which == 0) tx_hold_done = 1'b1;
      processor_serve(idv, what);
      expect_tx(msg_m3(mac_of(D2, rh, ra, idv, db[idv])), {what, ": M3"});
      wait_end(CodeTimeoutMsg, what, -1, 10000);
      expect_end(CodeTimeoutMsg);
      @(negedge clk);
      tx_hold_done = 1'b0;
      wait_tx_strobe();
      // A late M4 in IDLE is dropped: no session key.
      send(msg_m4(0));
      wait_taken_all({what, ": late M4"});
      expect_no_sk({what, ": late M4"});
    end
    // PROVISION: no P2.
    wr(AdrCtrl, CtrlProvision);
    expect_tx({TProvReq}, "timeout in RX (P2)");
    wait_end(CodeTimeoutMsg, "timeout in RX (P2)", -1, 10000);
    expect_end(CodeTimeoutMsg);
    check_counters("timeouts");
    good_random("good after the timeouts");
    check_counters("timeouts, then good");
  endtask

  // Link status not 0 for M1, M3 and P1: LINK with STATUS.LINK_CODE.
  task automatic test_link();
    bit [31:0] st;
    bit [63:0] idv;
    bit [127:0] ra, rh;
    setup_arm();
    set_lock_cfg(100, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    @(negedge clk);
    tx_status_q.push_back(4'd5);
    start_session(rand128(), "M1 link failure");
    wait_end(CodeLink, "M1 link failure");
    expect_end(CodeLink);
    rd(AdrStatus, st);
    if (st[19:16] != 4'd5) fail($sformatf("STATUS.LINK_CODE %0d, expected 5", st[19:16]));
    expect_no_tx(50, "after the M1 link failure");
    // M3: no session key even if the head answers RESULT(0).
    idv = db_pick();
    ra  = rand128();
    rh  = rand128();
    start_session(ra, "M3 link failure");
    wait_tx_strobe();
    tx_status_q.push_back(4'd9);
    send(head_m2(ra, rh, idv, db[idv]));
    processor_serve(idv, "M3 link failure");
    expect_tx(msg_m3(mac_of(D2, rh, ra, idv, db[idv])), "M3 link failure: M3");
    wait_tx_strobe();
    send(msg_m4(0));
    wait_end(CodeLink, "M3 link failure");
    expect_end(CodeLink);
    rd(AdrStatus, st);
    if (st[19:16] != 4'd9) fail($sformatf("STATUS.LINK_CODE %0d, expected 9", st[19:16]));
    wait_taken_all("M4 after the M3 link failure");
    expect_no_sk("M4 after the M3 link failure");
    // P1.
    @(negedge clk);
    tx_status_q.push_back(4'd1);
    wr(AdrCtrl, CtrlProvision);
    expect_tx({TProvReq}, "P1 link failure");
    wait_end(CodeLink, "P1 link failure");
    expect_end(CodeLink, 1'b1);
    rd(AdrStatus, st);
    if (st[19:16] != 4'd1) fail($sformatf("STATUS.LINK_CODE %0d, expected 1", st[19:16]));
    // LINK_CODE keeps the last non-zero status through a good session.
    good_random("good after the link failures");
    rd(AdrStatus, st);
    if (st[19:16] != 4'd1)
      fail($sformatf("LINK_CODE %0d after a good session, expected 1", st[19:16]));
    check_counters("link");
  endtask

  // Waits until LOCK_LEFT is 0; returns the cycles since start.
  task automatic wait_lock_end(input int unsigned start, input int unsigned limit,
                               output int unsigned took);
    bit [31:0] v;
    do begin
      repeat (20) @(negedge clk);
      rd(AdrLockLeft, v);
    end while (v != 0 && cycle - start < limit);
    took = cycle - start;
    if (v != 0) fail($sformatf("lockout not over after %0d cycles", took));
  endtask

  // Lockout at FAIL_LIMIT with the reset values, requests refused with
  // LOCKED (not counting), CLEAR not ending it, reset ending it; the length
  // doubling up to LOCK_SHIFT_MAX; a good session clearing CONSEC.
  task automatic test_lockout();
    bit [31:0] v;
    int unsigned start, took, taken;
    setup_arm();
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    for (int n = 1; n <= 3; n++) begin
      bit [ 63:0] idv = db_pick();
      bit [127:0] ra = rand128();
      bad_m2_session(ra, head_m2(ra, rand128(), idv, rand256()), CodeMac, $sformatf(
                     "counterfeit %0d", n));
      if ((n == 3) != exp_lock_started) fail("model: lockout expected at the third failure");
    end
    if (last_irq_status[3] !== 1'b1) fail("IRQ LOCK not set at the lockout");
    expect_rd(AdrLockLeft, exp_lock_left, "LOCK_LEFT at the lockout (reset values)");
    if (exp_lock_left != 256) fail("model: 256 ticks expected");
    expect_status_bit(3, 1'b1, "STATUS.LOCKED");
    check_counters("lockout");
    // Requests refused with LOCKED: no message, no rng word, not counting.
    taken = rng_taken;
    push_nonce(rand128());
    wr(AdrCtrl, CtrlStart);
    wait_end(CodeLocked, "START in the lockout");
    expect_end(CodeLocked);
    wr(AdrCtrl, CtrlProvision);
    wait_end(CodeLocked, "PROVISION in the lockout");
    expect_end(CodeLocked);
    expect_no_tx(50, "requests in the lockout");
    if (rng_taken != taken) fail("rng words taken in the lockout");
    rng_q.delete();
    // ALARM and SELFTEST come before LOCKED (section 7.3).
    @(negedge clk);
    alarm = 1'b1;
    wr(AdrCtrl, CtrlStart);
    wait_end(CodeAlarm, "START with alarm_i in the lockout");
    expect_end(CodeAlarm);
    alarm = 1'b0;
    selftest_fail = 1'b1;
    wr(AdrCtrl, CtrlStart);
    wait_end(CodeSelftest, "START with selftest_fail_i in the lockout");
    expect_end(CodeSelftest);
    selftest_fail = 1'b0;
    check_counters("LOCKED refusals");
    rd(AdrLockLeft, v);
    if (v > 256 || v < 250) fail($sformatf("LOCK_LEFT %0d after the refusals", v));
    // CLEAR does not end it.
    wr(AdrCtrl, CtrlClear);
    repeat (4) @(negedge clk);
    expect_status_bit(3, 1'b1, "LOCKED after CLEAR");
    // LOCK_LEFT counts one per tick of 1,024 cycles.
    rd(AdrLockLeft, v);
    start = cycle;
    repeat (3 * TickCycles) @(negedge clk);
    begin
      bit [31:0] w;
      rd(AdrLockLeft, w);
      if (v - w < 2 || v - w > 4)
        fail($sformatf("LOCK_LEFT went from %0d to %0d in 3,072 cycles", v, w));
    end
    // Reset ends it.
    bench_reset();
    expect_rd(AdrLockLeft, 32'd0, "LOCK_LEFT after reset");
    expect_status_bit(3, 1'b0, "LOCKED after reset");
    // Doubling to the bound: FAIL_LIMIT 2, LOCK_SHIFT_MAX 3, LOCK_BASE 1.
    setup_arm();
    wr(AdrRngTimeout, 32'd4);
    set_lock_cfg(2, 3, 1);
    for (int n = 1; n <= 7; n++) begin
      fast_failure($sformatf("failure %0d", n));
      expect_rd(AdrConsec, n, $sformatf("CONSEC after failure %0d", n));
      if (n < 2) begin
        if (exp_lock_started) fail("model: no lockout below FAIL_LIMIT");
        expect_status_bit(3, 1'b0, "no lockout below FAIL_LIMIT");
        continue;
      end
      if (!exp_lock_started) fail("model: lockout expected");
      if (last_irq_status[3] !== 1'b1) fail($sformatf("IRQ LOCK not set at failure %0d", n));
      start = cycle;
      expect_rd(AdrLockLeft, exp_lock_left, $sformatf("LOCK_LEFT after failure %0d", n));
      if (exp_lock_left != (1 << (n - 2 > 3 ? 3 : n - 2)))
        fail($sformatf("model: %0d ticks after failure %0d", exp_lock_left, n));
      if (n == 4) begin
        wr(AdrCtrl, CtrlStart);
        wait_end(CodeLocked, "START in a doubled lockout");
        expect_end(CodeLocked);
      end
      wait_lock_end(start, (exp_lock_left + 2) * TickCycles, took);
      if (took + 64 < exp_lock_left * TickCycles || took > exp_lock_left * TickCycles + 64)
        fail($sformatf("lockout of %0d ticks ended after %0d cycles", exp_lock_left, took));
      $display("lockout %0d: %0d ticks, over after %0d cycles", n, exp_lock_left, took);
      check_counters($sformatf("lockout %0d", n));
    end
    wr(AdrRngTimeout, 32'd5000);
    good_random("good after the lockouts");
    check_counters("CONSEC cleared by a good session");
    fast_failure("failure after the good session");
    expect_status_bit(3, 1'b0, "one failure after a good session: no lockout");
    check_counters("lockout");
  endtask

  // CONSEC saturating at 255 (with FAIL_LIMIT 255); the 32-bit counters
  // saturating at all-ones from a preloaded value.
  task automatic test_saturate();
    int unsigned took;
    setup_arm();
    wr(AdrRngTimeout, 32'd1);
    set_lock_cfg(255, 0, 1);
    for (int n = 1; n <= 254; n++) fast_failure($sformatf("failure %0d", n));
    check_counters("254 failures");
    expect_status_bit(3, 1'b0, "no lockout at 254 failures");
    fast_failure("failure 255");
    check_counters("255 failures");
    expect_status_bit(3, 1'b1, "lockout at failure 255");
    wait_lock_end(cycle, 4 * TickCycles, took);
    fast_failure("failure 256");
    if (exp_consec != 255) fail("model: CONSEC 255 expected");
    check_counters("256 failures: CONSEC saturated");
    expect_rd(AdrLockLeft, 32'd1, "lockout after failure 256");
    wait_lock_end(cycle, 4 * TickCycles, took);
    // The 32-bit counters one below all-ones: preloaded through the
    // hierarchy (2^32 sessions are out of reach), then counted by sessions.
    @(negedge clk);
    force u_dut.u_csr.csr_ok_count_q = 32'hFFFF_FFFE;
    force u_dut.u_csr.csr_fail_count_q = 32'hFFFF_FFFE;
    force u_dut.u_csr.csr_lock_count_q = 32'hFFFF_FFFE;
    force u_dut.u_csr.csr_prov_count_q = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.u_csr.csr_ok_count_q;
    release u_dut.u_csr.csr_fail_count_q;
    release u_dut.u_csr.csr_lock_count_q;
    release u_dut.u_csr.csr_prov_count_q;
    exp_ok = 32'hFFFF_FFFE;
    exp_fail = 32'hFFFF_FFFE;
    exp_lock_count = 32'hFFFF_FFFE;
    exp_prov = 32'hFFFF_FFFE;
    check_counters("preloaded");
    wr(AdrRngTimeout, 32'd5000);
    set_lock_cfg(1, 0, 1);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    for (int i = 0; i < 3; i++) begin
      good_random($sformatf("good at saturation %0d", i));
      begin
        bit [63:0] idv = db_pick();
        provision_answer(msg_p2(idv, db[idv]), CodeOk, $sformatf("provisioning at saturation %0d", i
                         ));
      end
      fast_failure($sformatf("failure at saturation %0d", i));
      check_counters($sformatf("saturation %0d", i));
      wait_lock_end(cycle, 4 * TickCycles, took);
    end
    expect_rd(AdrOkCount, 32'hFFFF_FFFF, "OK_COUNT saturated");
    expect_rd(AdrFailCount, 32'hFFFF_FFFF, "FAIL_COUNT saturated");
    expect_rd(AdrLockCount, 32'hFFFF_FFFF, "LOCK_COUNT saturated");
    expect_rd(AdrProvCount, 32'hFFFF_FFFF, "PROV_COUNT saturated");
  endtask

  // PROVISION: P1, P2 into ID_H and PROV_K, the PROV_K[7] read clearing
  // all eight, PROV_K kept through a session, an alarm and a lockout,
  // cleared by CLEAR; refusals, malformed P2, the session key port cleared.
  task automatic test_provision();
    bit [ 63:0] idv;
    bit [255:0] k;
    bit [ 31:0] st;
    setup_arm();
    set_lock_cfg(100, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    idv = {$urandom, $urandom};
    k   = rand256();
    provision_answer(msg_p2(idv, k), CodeOk, "provisioning");
    expect_no_sk("provisioning");
    expect_rd(AdrIdHLo, idv[31:0], "provisioning: ID_H_LO");
    expect_rd(AdrIdHHi, idv[63:32], "provisioning: ID_H_HI");
    check_counters("provisioning");
    expect_prov_k(k, "provisioning");
    expect_prov_k('0, "after the PROV_K[7] read");
    // PROV_K[7] read first: all eight cleared.
    idv = {$urandom, $urandom};
    k   = rand256();
    provision_answer(msg_p2(idv, k), CodeOk, "second provisioning");
    expect_rd(AdrProvK0 + 12'h10, k[127:96], "second provisioning: PROV_K[4]");
    expect_rd(AdrProvK0 + 12'h1C, k[31:0], "second provisioning: PROV_K[7]");
    expect_prov_k('0, "after the PROV_K[7] read");
    // Kept through a good session, a failed one, an alarm; cleared by CLEAR.
    k = rand256();
    provision_answer(msg_p2(idv, k), CodeOk, "third provisioning");
    good_random("good after provisioning");
    begin
      bit [127:0] ra = rand128();
      bit [ 63:0] hid = db_pick();
      bad_m2_session(ra, head_m2(ra, rand128(), hid, rand256()), CodeMac,
                     "counterfeit after provisioning");
    end
    // PROV_K[0..6] reads change nothing, in any order and repeated.
    for (int n = 0; n < 2; n++)
      for (int i = 6; i >= 0; i--)
        expect_rd(AdrProvK0 + 12'(4 * i), k[255-32*i-:32], $sformatf("PROV_K[%0d] kept", i));
    wr(AdrCtrl, CtrlClear);
    repeat (2) @(negedge clk);
    expect_prov_k('0, "PROV_K after CLEAR");
    // Zeroized by an alarm_i or selftest_fail_i pulse and at a lockout's
    // start (section 15.1).
    for (int which = 0; which < 3; which++) begin
      string what = which == 0 ? "alarm_i" : which == 1 ? "selftest_fail_i" : "a lockout start";
      k = rand256();
      provision_answer(msg_p2(idv, k), CodeOk, {"provisioning before ", what});
      expect_rd(AdrProvK0, k[255:224], {"PROV_K[0] before ", what});
      if (which < 2) begin
        @(negedge clk);
        if (which == 0) alarm = 1'b1;
        else selftest_fail = 1'b1;
        @(negedge clk);
        alarm = 1'b0;
        selftest_fail = 1'b0;
        @(negedge clk);
      end else begin
        set_lock_cfg(exp_consec + 1, 0, 1);
        bad_m2_session(rand128(), msg_m4(0), CodeFormat, "failure starting a lockout", 1'b0);
        if (!exp_lock_started) fail("model: lockout expected");
      end
      expect_prov_k('0, {"PROV_K after ", what});
    end
    begin
      int unsigned took;
      wait_lock_end(cycle, 4 * TickCycles, took);
    end
    set_lock_cfg(100, 6, 256);
    check_counters("provisioning, then sessions");
    // A session key in the port is cleared at the PROVISION start.
    begin
      bit [ 63:0] hid = db_pick();
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      start_session(ra, "session with SK left");
      send(head_m2(ra, rh, hid, db[hid]));
      processor_serve(hid, "session with SK left");
      expect_tx(msg_m3(mac_of(D2, rh, ra, hid, db[hid])), "session with SK left: M3");
      wait_tx_strobe();
      sk_expected = 1'b1;
      send(msg_m4(0));
      wait_end(CodeOk, "session with SK left");
      expect_end(CodeOk);
      sk_expected = 1'b0;
      if (sk_valid !== 1'b1) fail("SK not held");
    end
    k = rand256();
    provision_answer(msg_p2(idv, k), CodeOk, "provisioning with SK left");
    expect_no_sk("the PROVISION start clears the session key port");
    // Refusal by the head: REFUSED with REMOTE, counts; PROV_K unchanged.
    provision_answer(msg_m4(CodeProvDenied), CodeRefused, "P1 refused", CodeProvDenied);
    provision_answer(msg_m4(CodeNokey), CodeRefused, "P1 refused (NOKEY)", CodeNokey);
    // Malformed P2.
    begin
      bytes_t m = msg_p2(idv, rand256());
      m.pop_back();
      provision_answer(m, CodeFormat, "truncated P2 (40 bytes)");
      m = msg_p2(idv, rand256());
      m.push_back(8'h5a);
      provision_answer(m, CodeFormat, "long P2 (42 bytes)");
      m = msg_p2(idv, rand256());
      m[0] = TResp;
      provision_answer(m, CodeFormat, "P2 with type 0x12");
      provision_answer(msg_m4(0), CodeFormat, "RESULT(0) in place of P2");
      provision_answer(head_m2(rand128(), rand128(), idv, rand256()), CodeFormat,
                       "M2 in place of P2");
    end
    expect_prov_k(k, "PROV_K after the refused and malformed answers");
    check_counters("provisioning refusals");
    rd(AdrStatus, st);
    if (st[11:8] != 4'(CodeFormat)) fail("STATUS.CODE after the last case");
    good_random("good after the provisioning cases");
    check_counters("provisioning, then good");
  endtask

  // ------------------------------------------------------------ phases
  // The steps of a session and of a provisioning in which an event (ABORT,
  // CLEAR, reset, alarm_i, selftest_fail_i) is applied.
  localparam int PhRng = 0;
  localparam int PhTxM1 = 1;
  localparam int PhTxWaitM1 = 2;
  localparam int PhRxM2 = 3;
  localparam int PhRxM2Part = 4;
  localparam int PhDecideM2 = 5;
  localparam int PhKeyWait = 6;
  localparam int PhMid = 7;
  localparam int PhMacTh = 8;
  localparam int PhCmp = 9;
  localparam int PhMacTa = 10;
  localparam int PhTxM3 = 11;
  localparam int PhTxWaitM3 = 12;
  localparam int PhRxM4 = 13;
  localparam int PhDecideM4 = 14;
  localparam int PhMacSk = 15;
  localparam int PhTxP1 = 16;
  localparam int PhTxWaitP1 = 17;
  localparam int PhRxP2 = 18;
  localparam int PhDecideP2 = 19;
  localparam int PhCount = 20;

  localparam int EvAbort = 0;
  localparam int EvClear = 1;
  localparam int EvReset = 2;
  localparam int EvAlarm = 3;
  localparam int EvSelftest = 4;

  function automatic string ph_name(input int ph);
    case (ph)
      PhRng: return "RNG (two of four words)";
      PhTxM1: return "TX of M1 (5 of 17 bytes)";
      PhTxWaitM1: return "TX_WAIT of M1";
      PhRxM2: return "RX before M2";
      PhRxM2Part: return "RX with 20 of 57 bytes of M2";
      PhDecideM2: return "DECIDE on M2";
      PhKeyWait: return "KEY_WAIT with three KEY words";
      PhMid: return "MID (key load)";
      PhMacTh: return "MAC T_H'";
      PhCmp: return "CMP";
      PhMacTa: return "MAC T_A";
      PhTxM3: return "TX of M3 (10 of 33 bytes)";
      PhTxWaitM3: return "TX_WAIT of M3";
      PhRxM4: return "RX before M4";
      PhDecideM4: return "DECIDE on M4";
      PhMacSk: return "MAC SK";
      PhTxP1: return "TX of P1 (0 of 1 byte)";
      PhTxWaitP1: return "TX_WAIT of P1";
      PhRxP2: return "RX before P2";
      PhDecideP2: return "DECIDE on P2";
      default: return "?";
    endcase
  endfunction

  function automatic int ph_state(input int ph);
    case (ph)
      PhRng: return StRng;
      PhTxM1, PhTxM3, PhTxP1: return StTx;
      PhTxWaitM1, PhTxWaitM3, PhTxWaitP1: return StTxWait;
      PhRxM2, PhRxM2Part, PhRxM4, PhRxP2: return StRx;
      PhDecideM2, PhDecideM4, PhDecideP2: return StDecide;
      PhKeyWait: return StKeyWait;
      PhMid: return StMid;
      PhMacTh, PhMacTa, PhMacSk: return StMac;
      PhCmp: return StCmp;
      default: return StIdle;
    endcase
  endfunction

  function automatic string ev_name(input int ev);
    case (ev)
      EvAbort: return "CTRL.ABORT";
      EvClear: return "CTRL.CLEAR";
      EvReset: return "reset";
      EvAlarm: return "alarm_i";
      default: return "selftest_fail_i";
    endcase
  endfunction

  // Waits at falling edges for the cycle before the one-cycle step (the
  // CTRL write acts one cycle after its acceptance) or for the step itself.
  task automatic wait_pre(input int ph, input bit early, input string what);
    if (!early || !(ph_state(ph) inside {StDecide, StCmp})) begin
      wait_state(ph_state(ph), what);
      return;
    end
    if (ph == PhCmp) begin
      // The MAC's done cycle: CMP follows.
      wait_state(StMac, what);
      while (!(dut_state == 5'(StMac) && dut_mac_done)) @(negedge clk);
    end else begin
      // The cycle in which the message's last byte is taken: DECIDE follows.
      int unsigned start = cycle;
      @(negedge clk);
      while (!(lnk_rx_valid && lnk_rx_ready && lnk_rx_last) && cycle - start < 20000)
      @(negedge clk);
    end
  endtask

  bit [127:0] ph_ra, ph_rh;
  bit [ 63:0] ph_id;
  bit [255:0] ph_k;

  // Runs a session (or a provisioning) into the phase and returns at the
  // falling edge where the event is to be applied; early: the event acts
  // one cycle later (a CTRL write).
  task automatic reach_phase(input int ph, input bit early);
    string what = ph_name(ph);
    bit prov = ph >= PhTxP1;
    ph_ra = rand128();
    ph_rh = rand128();
    ph_id = db_pick();
    ph_k  = db[ph_id];
    if (prov) begin
      if (ph == PhTxP1) tx_stall_at = 0;
      if (ph == PhTxWaitP1) tx_hold_done = 1'b1;
      wr(AdrCtrl, CtrlProvision);
      if (ph == PhTxP1 || ph == PhTxWaitP1) begin
        wait_pre(ph, early, what);
        return;
      end
      expect_tx({TProvReq}, {what, ": P1"});
      wait_tx_strobe();
      if (ph == PhDecideP2) send(msg_p2(ph_id, rand256()));
      wait_pre(ph, early, what);
      return;
    end
    if (ph == PhTxM1) tx_stall_at = 5;
    if (ph == PhTxWaitM1) tx_hold_done = 1'b1;
    push_nonce(ph_ra, ph == PhRng ? 2 : 4);
    wr(AdrCtrl, CtrlStart);
    if (ph <= PhTxWaitM1) begin
      wait_pre(ph, early, what);
      if (ph == PhTxM1) while (tx_cur.size() != 5) @(negedge clk);
      return;
    end
    expect_tx(msg_m1(ph_ra), {what, ": M1"});
    wait_tx_strobe();
    if (ph == PhRxM2) begin
      wait_pre(ph, early, what);
      repeat (5) @(negedge clk);
      return;
    end
    if (ph == PhRxM2Part) rx_hold_at = 20;
    send(head_m2(ph_ra, ph_rh, ph_id, ph_k));
    if (ph == PhRxM2Part) begin
      wait_pre(ph, early, what);
      while (!(rx_active && rx_pos == 20)) @(negedge clk);
      repeat (3) @(negedge clk);
      return;
    end
    if (ph == PhDecideM2) begin
      wait_pre(ph, early, what);
      return;
    end
    wait_key_request(ph_id, what);
    if (ph == PhKeyWait) begin
      for (int i = 0; i < 3; i++) wr(AdrKey0 + 12'(4 * i), ph_k[255-32*i-:32]);
      wait_pre(ph, early, what);
      return;
    end
    if (ph == PhTxM3) tx_stall_at = 10;
    if (ph == PhTxWaitM3) tx_hold_done = 1'b1;
    write_key(ph_k);
    wr(AdrCtrl, CtrlKeyDone);
    if (ph == PhMid || ph == PhMacTh || ph == PhCmp) begin
      if (ph == PhMacTh) wait_state(StMid, what);
      wait_pre(ph, early, what);
      if (ph == PhMacTh) repeat (20) @(negedge clk);
      return;
    end
    if (ph == PhMacTa) begin
      wait_state(StCmp, what);
      wait_pre(ph, early, what);
      repeat (20) @(negedge clk);
      return;
    end
    if (ph == PhTxM3 || ph == PhTxWaitM3) begin
      wait_state(StCmp, what);
      wait_pre(ph, early, what);
      if (ph == PhTxM3) while (tx_cur.size() != 10) @(negedge clk);
      return;
    end
    expect_tx(msg_m3(mac_of(D2, ph_rh, ph_ra, ph_id, ph_k)), {what, ": M3"});
    wait_tx_strobe();
    if (ph == PhRxM4) begin
      wait_pre(ph, early, what);
      repeat (5) @(negedge clk);
      return;
    end
    send(msg_m4(0));
    if (ph == PhMacSk) begin
      wait_pre(ph, early, what);
      repeat (20) @(negedge clk);
      return;
    end
    wait_pre(ph, early, what);
  endtask

  // The event applied at this falling edge; returns the state in which it
  // acts.
  task automatic apply_event(input int ev, output int act_state);
    bit [31:0] rdata;
    bit err;
    case (ev)
      EvAbort, EvClear: begin
        wb_access_now(1'b1, AdrCtrl, ev == EvAbort ? CtrlAbort : CtrlClear, 4'hF, rdata, err);
        act_state = dut_state;
        if (err) fail("ERR on the CTRL write");
      end
      EvReset: begin
        act_state = dut_state;
        bench_reset_now();
      end
      default: begin
        act_state = dut_state;
        if (ev == EvAlarm) alarm = 1'b1;
        else selftest_fail = 1'b1;
        repeat (3) @(negedge clk);
        alarm = 1'b0;
        selftest_fail = 1'b0;
      end
    endcase
  endtask

  // The event in every phase: the session ends with the event's code (reset:
  // every register at its reset value), nothing more is sent, no session key,
  // K zeroized; CLEAR also clears PROV_K; then a good session.
  task automatic test_phases(input int ev);
    int code = ev == EvAlarm ? CodeAlarm : ev == EvSelftest ? CodeSelftest : CodeAbort;
    bit early = (ev == EvAbort || ev == EvClear);
    setup_arm();
    set_lock_cfg(200, 6, 256);
    for (int i = 0; i < 3; i++) db_add({$urandom, $urandom}, rand256());
    // At the start (alarm_i, selftest_fail_i): refused with the code, no
    // message, no rng word, SK cleared.
    if (ev == EvAlarm || ev == EvSelftest) begin
      int unsigned taken;
      for (int which = 0; which < 2; which++) begin
        string what = $sformatf("%s high at %s", ev_name(ev), which ? "PROVISION" : "START");
        @(negedge clk);
        if (ev == EvAlarm) alarm = 1'b1;
        else selftest_fail = 1'b1;
        taken = rng_taken;
        push_nonce(rand128());
        wr(AdrCtrl, which ? CtrlProvision : CtrlStart);
        wait_end(code, what);
        expect_end(code);
        expect_no_tx(50, what);
        if (rng_taken != taken) fail({what, ": rng words taken"});
        alarm = 1'b0;
        selftest_fail = 1'b0;
        rng_q.delete();
      end
      // Both high: ALARM first.
      @(negedge clk);
      alarm = 1'b1;
      selftest_fail = 1'b1;
      wr(AdrCtrl, CtrlStart);
      wait_end(CodeAlarm, "both high at START: ALARM first");
      expect_end(CodeAlarm);
      alarm = 1'b0;
      selftest_fail = 1'b0;
      rng_q.delete();
      // A session key in the port is cleared by the level.
      begin
        bit [ 63:0] hid = db_pick();
        bit [127:0] ra = rand128();
        bit [127:0] rh = rand128();
        start_session(ra, "session with SK left");
        send(head_m2(ra, rh, hid, db[hid]));
        processor_serve(hid, "session with SK left");
        expect_tx(msg_m3(mac_of(D2, rh, ra, hid, db[hid])), "session with SK left: M3");
        wait_tx_strobe();
        sk_expected = 1'b1;
        send(msg_m4(0));
        wait_end(CodeOk, "session with SK left");
        expect_end(CodeOk);
        sk_expected = 1'b0;
        if (sk_valid !== 1'b1) fail("SK not held");
        @(negedge clk);
        if (ev == EvAlarm) alarm = 1'b1;
        else selftest_fail = 1'b1;
        @(negedge clk);
        alarm = 1'b0;
        selftest_fail = 1'b0;
        @(negedge clk);
        expect_no_sk({ev_name(ev), " clears the session key port"});
      end
      check_counters({ev_name(ev), " at the start"});
    end
    for (int ph = 0; ph < PhCount; ph++) begin
      string what = $sformatf("%s in %s", ev_name(ev), ph_name(ph));
      int act;
      int unsigned bytes;
      bit prov = ph >= PhTxP1;
      bit [255:0] prov_k_before = rand256();
      if (ev == EvClear || ev == EvReset) begin
        // PROV_K holds a key, to be cleared.
        provision_answer(msg_p2(ph_id, prov_k_before), CodeOk, {what, ": provisioning before"});
      end
      reach_phase(ph, early);
      tx_msgs.delete();
      bytes = tx_bytes;
      apply_event(ev, act);
      if (act != ph_state(ph))
        fail($sformatf("%s: bench: the event acted in state %0d, not %0d", what, act, ph_state(ph)
             ));
      // The bench link drops the half-offered message (a link reset).
      tx_stall_at = -1;
      rx_hold_at  = -1;
      rng_q.delete();
      if (ev != EvReset && (ph == PhTxM1 || ph == PhTxM3)) begin
        if (ph == PhTxM1) expect_cut(msg_m1(ph_ra), 5, what);
        else expect_cut(msg_m3(mac_of(D2, ph_rh, ph_ra, ph_id, ph_k)), 10, what);
        bytes = tx_bytes;
      end
      if (ev == EvReset) begin
        tx_cur = {};
        repeat (2) @(negedge clk);
        check_reset_values(what);
        setup_arm();
        set_lock_cfg(200, 6, 256);
      end else begin
        wait_end(code, what);
        expect_end(code);
        expect_no_tx(100, what);
        if (tx_bytes != bytes)
          fail($sformatf("%s: %0d bytes sent after the event", what, tx_bytes - bytes));
        if (tx_cur.size() != 0 || tx_cuts.size() != 0) fail({what, ": bytes left on the stream"});
        tx_cur = {};
        if (ev == EvClear) expect_prov_k('0, {what, ": PROV_K"});
        else if (ev == EvAbort) begin
          for (int i = 0; i < 7; i++)
          expect_rd(AdrProvK0 + 12'(4 * i), 32'h0, $sformatf("%s: PROV_K[%0d]", what, i));
        end
      end
      expect_no_sk(what);
      expect_status_bit(1, 1'b0, {what, ": KEY_LOADED"});
      @(negedge clk);
      tx_hold_done = 1'b0;
      wait_tx_strobe();
      tx_msgs.delete();
      wait_taken_all(what);
      wr(AdrIrqStatus, 32'hF);
      check_counters(what);
      good_random({what, ": good session after"});
      if (prov) provision_answer(msg_p2(ph_id, db[ph_id]), CodeOk, {what, ": provisioning after"});
      expect_prov_k(prov ? db[ph_id] : 256'h0, {what, ": PROV_K"});
      check_counters({what, ": after"});
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    int count;
    if (!$value$plusargs("test=%s", test)) test = "good";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("count=%d", count)) count = 8;
    rng_gaps = $test$plusargs("rng_gaps");
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    wb_we = 1'b0;
    wb_adr = '0;
    wb_wdat = '0;
    wb_sel = '0;
    alarm = 1'b0;
    selftest_fail = 1'b0;
    sk_ack = 1'b0;
    rst_n = 1'b0;
    bench_reset();
    case (test)
      "regs": test_regs();
      "good": test_good(count);
      "keyreq": test_keyreq(count);
      "counterfeit": test_counterfeit(count);
      "replay": test_replay(count);
      "tamper": test_tamper(count);
      "format": test_format();
      "refused": test_refused();
      "timeout": test_timeout();
      "link": test_link();
      "lockout": test_lockout();
      "saturate": test_saturate();
      "provision": test_provision();
      "abort": test_phases(EvAbort);
      "clear": test_phases(EvClear);
      "reset": test_phases(EvReset);
      "alarm": test_phases(EvAlarm);
      "selftest": test_phases(EvSelftest);
      default: fail($sformatf("unknown test %s", test));
    endcase
    $display("%0d good sessions, %0d failures ended", sessions_ok, exp_fail);
    `TB_FINISH
  end
endmodule
