// HEAD bench of puf_auth (ROLE 0): the bench plays the ARM, the link's client
// streams, the key port and the rng stream; expected messages, MACs, session
// keys and lockout lengths from the C reference over DPI (tests/model/auth).
// Events (ABORT, CLEAR, reset, alarm_i, selftest_fail_i) are applied in every
// step of a session, a refusal and a P2.
`timescale 1ns / 1ps
`include "tb_common.svh"

module tb_auth_head;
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

  // Codes (section 9.1).
  localparam int CodeOk = 0;
  localparam int CodeMac = 1;
  localparam int CodeFormat = 2;
  localparam int CodeLink = 3;
  localparam int CodeTimeoutMsg = 4;
  localparam int CodeTimeoutRng = 5;
  localparam int CodeNokey = 7;
  localparam int CodeLocked = 8;
  localparam int CodeAlarm = 9;
  localparam int CodeSelftest = 10;
  localparam int CodeProvDenied = 11;
  localparam int CodeAbort = 13;

  // Types and domains (section 4).
  localparam byte unsigned TChal = 8'h11;
  localparam byte unsigned TResp = 8'h12;
  localparam byte unsigned TConf = 8'h13;
  localparam byte unsigned TResult = 8'h14;
  localparam byte unsigned TProvReq = 8'h21;
  localparam byte unsigned TProvKey = 8'h22;

  // Latency targets: last byte of M1 to the first byte of M2, and of M3 to M4.
  localparam int unsigned TargetM1M2 = 400;
  localparam int unsigned TargetM3M4 = 300;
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
  `TB_WATCHDOG(clk, 4_000_000)

  puf_auth #(
      .ROLE(0)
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
  // until taken (link specification 4.1).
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
  // status of tx_status_q (0 when empty); tx_hold_done withholds strobes.
  bytes_t            tx_msgs                   [$];
  int unsigned       tx_first_cycles           [$];
  int unsigned       tx_done_cycles            [$];
  bytes_t            tx_cur;
  bit                tx_in_flight = 1'b0;
  bit                tx_seen_valid = 1'b0;
  int unsigned       tx_first_cycle = 0;
  int                tx_countdown = 0;
  int                tx_done_delay = 20;
  bit                tx_hold_done = 1'b0;
  bit          [3:0] tx_status_q               [$];
  bytes_t            tx_cuts                   [$];
  bit                tx_cut_status = 1'b0;
  bit                tx_flight_valid_ok = 1'b0;
  // Holds ready low once the message being offered has this many bytes.
  int                tx_stall_at = -1;
  bit                tx_stalled_q = 1'b0;
  int unsigned       tx_bytes = 0;

  always @(posedge clk) begin : tx_sink
    if (!rst_n) begin
      tx_in_flight = 1'b0;
      tx_seen_valid = 1'b0;
      tx_cur = {};
      lnk_tx_ready  <= 1'b1;
      lnk_tx_done   <= 1'b0;
      lnk_tx_status <= 4'd0;
    end else begin
      bit strobe;
      strobe = 1'b0;
      if (lnk_tx_valid && !tx_seen_valid) begin
        tx_seen_valid  = 1'b1;
        tx_first_cycle = cycle;
      end
      // While ready is held low by tx_stall_at (and in the cycle after its
      // release, ready being a flop) only a message in flight is checked.
      if (lnk_tx_valid && (tx_stall_at >= 0 || tx_stalled_q ? tx_in_flight : !lnk_tx_ready) &&
          !tx_flight_valid_ok)
        fail("lnk_tx_valid_o high while the previous message is in flight");
      if (lnk_tx_valid && lnk_tx_ready) begin
        tx_cur.push_back(lnk_tx_data);
        tx_bytes++;
        if (lnk_tx_last) begin
          // A cut message (section 7.6) is 256 bytes: the link drops it
          // (LENGTH) with its strobe at once; it is kept apart for checks.
          tx_cut_status = (tx_cur.size() == 256);
          if (tx_cut_status) tx_cuts.push_back(tx_cur);
          else begin
            tx_msgs.push_back(tx_cur);
            tx_first_cycles.push_back(tx_first_cycle);
          end
          tx_cur = {};
          tx_seen_valid = 1'b0;
          tx_in_flight = 1'b1;
          tx_countdown = tx_cut_status ? 0 : tx_done_delay;
        end
      end else if (tx_in_flight && !tx_hold_done) begin
        if (tx_countdown <= 0) begin
          strobe = 1'b1;
          tx_in_flight = 1'b0;
          tx_done_cycles.push_back(cycle + 1);
        end else begin
          tx_countdown--;
        end
      end
      lnk_tx_done <= strobe;
      if (strobe && tx_cut_status) lnk_tx_status <= 4'd4;
      else if (strobe) lnk_tx_status <= tx_status_q.size() != 0 ? tx_status_q.pop_front() : 4'd0;
      lnk_tx_ready <= !tx_in_flight && !strobe &&
          !(tx_stall_at >= 0 && tx_cur.size() >= tx_stall_at);
      tx_stalled_q = (tx_stall_at >= 0);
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

  // ------------------------------------------------------------ key port
  // The key generator's port: held until key_ack_o, cleared at that edge.
  bit                  key_offer = 1'b0;
  bit          [255:0] key_offer_value;
  int unsigned         keys_taken = 0;

  always @(posedge clk) begin : key_source
    if (!rst_n) begin
      key_valid <= 1'b0;
      key_port  <= '0;
    end else if (key_valid && key_ack) begin
      key_valid <= 1'b0;
      key_port  <= '0;
      keys_taken++;
    end else if (key_offer && !key_valid) begin
      key_valid <= 1'b1;
      key_port  <= key_offer_value;
      key_offer = 1'b0;
    end
    if (key_ack && !key_valid) fail("key_ack_o without key_valid_i");
  end

  // ------------------------------------------------------------ interrupt
  int unsigned irq_rise_cycle = 0;
  logic        irq_prev = 1'b0;
  always @(posedge clk) begin
    if (irq === 1'b1 && irq_prev !== 1'b1) irq_rise_cycle = cycle;
    irq_prev <= irq;
  end

  // ------------------------------------------------------------ Wishbone
  task automatic wb_access(input bit we, input bit [11:0] adr, input bit [31:0] data,
                           input bit [3:0] sel, output bit [31:0] rdata, output bit err);
    @(negedge clk);
    wb_access_now(we, adr, data, sel, rdata, err);
  endtask

  // The request driven from the current falling edge.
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
  bit [255:0] head_key;
  bit [63:0] head_id;
  int unsigned worst_m1m2 = 0;
  int unsigned worst_m3m4 = 0;
  int unsigned worst_m1m2_loading = 0;
  int unsigned sessions_ok = 0;

  function automatic bit counts(input int code);
    return code inside {CodeMac, CodeFormat, CodeLink, CodeTimeoutMsg, CodeTimeoutRng, 6,
                        CodeProvDenied, 12};
  endfunction

  // The counters saturate at all-ones (section 7.5).
  function automatic int unsigned sat32_inc(input int unsigned v);
    return v == 32'hFFFF_FFFF ? v : v + 1;
  endfunction

  // Section 7.5 and 9.2 bookkeeping; returns the expected LOCK_LEFT start.
  task automatic expect_end(input int code, input bit provisioning = 1'b0);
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
          exp_lock_left  = ticks;
          exp_lock_count = sat32_inc(exp_lock_count);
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

  function automatic bytes_t msg_m3(input bit [255:0] tag);
    bytes_t m = vec_bytes(tag, 32);
    m.push_front(TConf);
    return m;
  endfunction

  function automatic bytes_t msg_m4(input int code);
    bytes_t m = {TResult, 8'(code)};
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

  task automatic push_nonce(input bit [127:0] r);
    @(negedge clk);
    for (int i = 3; i >= 0; i--) rng_q.push_back(r[32*i+:32]);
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

  task automatic expect_tx(input bytes_t want, input string what, output int unsigned first_cycle,
                           input int unsigned limit = 20000);
    bytes_t got;
    bit ok;
    first_cycle = 0;
    get_tx(got, ok, limit);
    if (!ok) begin
      fail($sformatf("%s: no message sent, expected %s", what, hex(want)));
      return;
    end
    first_cycle = tx_first_cycles.pop_front();
    if (got != want) fail($sformatf("%s: sent %s, expected %s", what, hex(got), hex(want)));
  endtask

  // Waits until the message in flight has had its done strobe.
  task automatic wait_tx_strobe();
    @(negedge clk);
    while (tx_in_flight) @(negedge clk);
  endtask

  task automatic expect_no_tx(input int unsigned cycles, input string what);
    repeat (cycles) @(negedge clk);
    if (tx_msgs.size() != 0) begin
      fail($sformatf("%s: unexpected message %s", what, hex(tx_msgs[0])));
      tx_msgs.delete();
      tx_first_cycles.delete();
    end
  endtask

  // Waits until STATUS shows IDLE with BUSY low, then checks CODE.
  task automatic wait_idle(input int code, input string what, input int unsigned limit = 20000);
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
  endtask

  task automatic expect_status_bit(input int bit_index, input bit want, input string what);
    bit [31:0] st;
    rd(AdrStatus, st);
    if (st[bit_index] !== want)
      fail($sformatf("%s: STATUS[%0d] = %0b, expected %0b", what, bit_index, st[bit_index], want));
  endtask

  // Key on the port; taken (acknowledged) and KEY_LOADED within the key
  // load budget of section 13 (140 cycles) after the acknowledge.
  task automatic load_head_key(input bit [255:0] k);
    int unsigned taken = keys_taken;
    int unsigned start;
    @(negedge clk);
    key_offer_value = k;
    key_offer = 1'b1;
    head_key = k;
    start = cycle;
    while (keys_taken == taken) begin
      if (cycle - start > 2000) begin
        fail("key port not acknowledged");
        return;
      end
      @(negedge clk);
    end
    repeat (145) @(negedge clk);
    expect_status_bit(1, 1'b1, "KEY_LOADED 145 cycles after the key was taken");
  endtask

  // Waits until the block has taken n messages since the bench started.
  task automatic wait_taken(input int unsigned n);
    int unsigned start = cycle;
    @(negedge clk);
    while (rx_taken < n && cycle - start < 20000) @(negedge clk);
    if (rx_taken < n) fail("message not taken");
    repeat (2) @(negedge clk);
  endtask

  // Key offered on the port without waiting for the key load.
  task automatic offer_head_key(input bit [255:0] k);
    @(negedge clk);
    key_offer_value = k;
    key_offer = 1'b1;
    head_key = k;
    while (key_valid !== 1'b1) @(negedge clk);
    while (key_valid !== 1'b0) @(negedge clk);
  endtask

  task automatic sk_take(input bit [255:0] want, input string what);
    int unsigned start = cycle;
    @(negedge clk);
    while (sk_valid !== 1'b1) begin
      if (cycle - start > 1000) begin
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

  task automatic expect_no_sk(input string what);
    if (sk_valid !== 1'b0) fail($sformatf("%s: sk_valid_o high", what));
    if (sk !== '0) fail($sformatf("%s: sk_o not 0", what));
  endtask

  // M1 sent and M2 checked; the nonce R_H is pushed on the rng stream.
  task automatic begin_session(input bit [127:0] ra, input bit [127:0] rh, input string what,
                               output int unsigned latency);
    int unsigned first;
    push_nonce(rh);
    send(msg_m1(ra));
    expect_tx(msg_m2(head_id, rh, mac_of(8'hD1, ra, rh, head_id, head_key)), {what, ": M2"}, first);
    latency = first - rx_last_cycle;
  endtask

  // A whole good session; checks M2, M4, SK, counters.
  task automatic good_session(input bit [127:0] ra, input bit [127:0] rh, input string what);
    int unsigned lat12, first;
    begin_session(ra, rh, what, lat12);
    if (lat12 > worst_m1m2) worst_m1m2 = lat12;
    send(msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key)));
    expect_tx(msg_m4(CodeOk), {what, ": M4"}, first);
    if (first - rx_last_cycle > worst_m3m4) worst_m3m4 = first - rx_last_cycle;
    sk_take(mac_of(8'hD3, ra, rh, head_id, head_key), what);
    wait_idle(CodeOk, what);
    expect_end(CodeOk);
    sessions_ok++;
  endtask

  // A refused request in IDLE: RESULT(code), that END.
  task automatic refused_request(input bytes_t req, input int code, input string what);
    int unsigned first;
    send(req);
    expect_tx(msg_m4(code), what, first);
    wait_idle(code, what);
    expect_end(code);
  endtask

  // A session whose M3 is the given one: refused with code.
  task automatic bad_m3_session(input bit [127:0] ra, input bit [127:0] rh, input bytes_t m3,
                                input int code, input string what);
    int unsigned lat, first;
    begin_session(ra, rh, what, lat);
    send(m3);
    expect_tx(msg_m4(code), {what, ": M4"}, first);
    wait_idle(code, what);
    expect_no_sk(what);
    expect_end(code);
  endtask

  // ------------------------------------------------------------ set-up
  task automatic bench_reset();
    @(negedge clk);
    bench_reset_now();
  endtask

  // The reset from the current falling edge.
  task automatic bench_reset_now();
    rst_n = 1'b0;
    rx_hold_at = -1;
    tx_stall_at = -1;
    rx_queue.delete();
    tx_msgs.delete();
    tx_first_cycles.delete();
    tx_status_q.delete();
    rng_q.delete();
    key_offer = 1'b0;
    tx_hold_done = 1'b0;
    rng_stall = 1'b0;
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

  task automatic enable_head(input bit [31:0] msg_timeout = 32'd20000);
    wr(AdrMsgTimeout, msg_timeout);
    wr(AdrIrqEnable, 32'hF);
    wr(AdrConfig, 32'h1);
  endtask

  task automatic set_lock_cfg(input int unsigned limit, input int unsigned shift,
                              input int unsigned base);
    fail_limit = limit;
    lock_shift_max = shift;
    lock_base = base;
    wr(AdrLockCfg, {16'(base), 4'h0, 4'(shift), 8'(limit)});
  endtask

  // ------------------------------------------------------------ tests
  task automatic test_regs();
    bit [31:0] v;
    expect_rd(AdrId, 32'h4155_0100, "ID");
    expect_rd(AdrParam, 32'h0000_0100, "PARAM (ROLE 0, version 1)");
    rd(AdrStatus, v);
    if (v[0] !== 1'b0 || v[1] !== 1'b0 || v[2] !== 1'b0 || v[3] !== 1'b0 || v[4] !== 1'b0 ||
        v[11:8] !== 4'd0 || v[24:20] !== 5'd0)
      fail($sformatf("STATUS after reset 0x%08h", v));
    expect_rd(AdrConfig, 32'h0, "CONFIG after reset");
    expect_rd(AdrMsgTimeout, 32'h0010_0000, "MSG_TIMEOUT reset");
    expect_rd(AdrRngTimeout, 32'h0000_1000, "RNG_TIMEOUT reset");
    expect_rd(AdrKeyTimeout, 32'h0100_0000, "KEY_TIMEOUT reset");
    expect_rd(AdrLockCfg, 32'h0100_0603, "LOCK_CFG reset");
    expect_rd(AdrLockLeft, 32'h0, "LOCK_LEFT reset");
    expect_rd(AdrIdHLo, head_id[31:0], "ID_H_LO");
    expect_rd(AdrIdHHi, head_id[63:32], "ID_H_HI");
    check_counters("after reset");
    expect_rd(AdrIrqStatus, 32'h0, "IRQ_STATUS reset");
    // ERR cases of section 11.3 that the HEAD has.
    expect_err(1'b0, AdrKey0, 32'h0, 4'hF, "KEY read in the HEAD role");
    expect_err(1'b1, AdrKey0, 32'h1, 4'hF, "KEY write in the HEAD role");
    expect_err(1'b0, AdrProvK0, 32'h0, 4'hF, "PROV_K read in the HEAD role");
    expect_err(1'b1, AdrCtrl, 32'h1, 4'hF, "CTRL.START in the HEAD role");
    expect_err(1'b1, AdrCtrl, 32'h2, 4'hF, "CTRL.PROVISION in the HEAD role");
    expect_err(1'b1, AdrConfig, 32'h1, 4'h1, "sub-word write");
    expect_err(1'b1, AdrStatus, 32'h1, 4'hF, "write to STATUS");
    expect_err(1'b1, AdrMsgTimeout, 32'h0, 4'hF, "MSG_TIMEOUT 0");
    expect_err(1'b1, AdrLockCfg, 32'h0100_0600, 4'hF, "FAIL_LIMIT 0");
    expect_err(1'b1, AdrLockCfg, 32'h0000_0603, 4'hF, "LOCK_BASE 0");
    expect_err(1'b0, 12'h100, 32'h0, 4'hF, "unmapped read");
    expect_rd(AdrLockCfg, 32'h0100_0603, "LOCK_CFG after refused writes");
    expect_rd(AdrMsgTimeout, 32'h0010_0000, "MSG_TIMEOUT after a refused write");
    // With CONFIG.EN = 0 the HEAD takes no message.
    load_head_key(rand256());
    send(msg_m1(rand128()));
    repeat (200) @(negedge clk);
    if (rx_taken != 0) fail("message taken with CONFIG.EN = 0");
    enable_head();
    push_nonce(rand128());
    repeat (600) @(negedge clk);
    if (rx_taken != 1) fail("message not taken after CONFIG.EN = 1");
  endtask

  // Worked example of section 6.4, typed in, then random sessions.
  task automatic test_good(input int count);
    bytes_t want_m2;
    int unsigned lat, first;
    bit [127:0] ra = 128'h00112233445566778899aabbccddeeff;
    bit [127:0] rh = 128'h0f1e2d3c4b5a69788796a5b4c3d2e1f0;
    enable_head();
    // Worst case of section 13: M1 arrives while the key load still runs.
    offer_head_key(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f);
    want_m2 = {
      TResp,
      vec_bytes(256'(64'h0123456789abcdef), 8),
      vec_bytes(256'(rh), 16),
      vec_bytes(256'h377d0e225e805bc2149f061d5894f91ba80745ace63892df8add228fbd57e55e, 32)
    };
    push_nonce(rh);
    send(msg_m1(ra));
    expect_tx(want_m2, "worked example M2", first);
    worst_m1m2_loading = first - rx_last_cycle;
    send(msg_m3(256'h304ba0b103f198e2993cd7636312560f81bd9481a3875e6ace355a31e471f4da));
    expect_tx(msg_m4(CodeOk), "worked example M4", first);
    if (first - rx_last_cycle > worst_m3m4) worst_m3m4 = first - rx_last_cycle;
    sk_take(256'h13c8b40109aff991f2005a53e2e58ce7fb5d3535df1dd726aecd194ad4606fd7,
            "worked example SK");
    wait_idle(CodeOk, "worked example");
    expect_end(CodeOk);
    check_counters("worked example");
    expect_rd(AdrIrqStatus, 32'h1, "IRQ DONE after the session");
    if (irq !== 1'b1) fail("irq_o low with DONE enabled");
    wr(AdrIrqStatus, 32'h1);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq_o high after clearing DONE");
    // Random sessions with the key kept, random link delays.
    for (int i = 0; i < count; i++) begin
      tx_done_delay = $urandom_range(0, 60);
      if (i % 5 == 4) load_head_key(rand256());
      good_session(rand128(), rand128(), $sformatf("session %0d", i));
    end
    check_counters("after the sessions");
    // A session key not taken is cleared at the next session's start.
    ra = rand128();
    rh = rand128();
    begin_session(ra, rh, "session with SK left", lat);
    send(msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key)));
    expect_tx(msg_m4(CodeOk), "session with SK left: M4", first);
    wait_idle(CodeOk, "session with SK left");
    expect_end(CodeOk);
    if (sk_valid !== 1'b1) fail("SK not held until taken");
    begin_session(rand128(), rand128(), "next session", lat);
    expect_no_sk("next session's start clears the session key port");
  endtask

  // Counterfeit arm: a T_A under a wrong key.
  task automatic test_counterfeit(input int count);
    enable_head();
    load_head_key(rand256());
    for (int i = 0; i < count; i++) begin
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      bit [255:0] wrong = rand256();
      bad_m3_session(ra, rh, msg_m3(mac_of(8'hD2, rh, ra, head_id, wrong)), CodeMac, $sformatf(
                     "counterfeit arm %0d", i));
      // T_H reflected as T_A, and SK as T_A: the domains keep them apart.
      ra = rand128();
      rh = rand128();
      bad_m3_session(ra, rh, msg_m3(mac_of(8'hD1, ra, rh, head_id, head_key)), CodeMac, $sformatf(
                     "T_H reflected as T_A %0d", i));
      if (exp_lock_left != 0) begin
        // Lockout after FAIL_LIMIT failures: checked in the lockout test.
        bench_reset();
        enable_head();
        load_head_key(rand256());
      end else check_counters($sformatf("counterfeit %0d", i));
      good_session(rand128(), rand128(), $sformatf("good after counterfeit %0d", i));
    end
  endtask

  // M3 of an earlier session, with the same and with a new R_A.
  task automatic test_replay(input int count);
    enable_head();
    load_head_key(rand256());
    for (int i = 0; i < count; i++) begin
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      bytes_t old_m3 = msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key));
      good_session(ra, rh, $sformatf("recorded session %0d", i));
      bad_m3_session(ra, rand128(), old_m3, CodeMac, $sformatf("replayed M3, same R_A %0d", i));
      bad_m3_session(rand128(), rand128(), old_m3, CodeMac, $sformatf("replayed M3 %0d", i));
      good_session(rand128(), rand128(), $sformatf("good after replay %0d", i));
      check_counters($sformatf("replay %0d", i));
    end
  endtask

  // One bit of one T_A byte flipped (the link's CRC recomputed: it is
  // delivered as any frame).
  task automatic test_tamper(input int count);
    enable_head();
    load_head_key(rand256());
    for (int i = 0; i < count; i++) begin
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      bytes_t m3 = msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key));
      int pos = $urandom_range(1, 32);
      m3[pos] ^= 8'(1 << $urandom_range(7));
      bad_m3_session(ra, rh, m3, CodeMac, $sformatf("tampered M3 byte %0d", pos));
      good_session(rand128(), rand128(), $sformatf("good after tamper %0d", i));
    end
    check_counters("tamper");
  endtask

  // Truncated, long and wrong-type messages, in IDLE and in the session.
  task automatic test_format();
    bytes_t m;
    bit [127:0] ra, rh;
    enable_head();
    set_lock_cfg(200, 6, 256);
    load_head_key(rand256());
    m = msg_m1(rand128());
    m.pop_back();
    refused_request(m, CodeFormat, "truncated M1 (16 bytes)");
    m = msg_m1(rand128());
    m.push_back(8'h00);
    refused_request(m, CodeFormat, "long M1 (18 bytes)");
    m = msg_m1(rand128());
    m[0] = 8'h15;
    refused_request(m, CodeFormat, "unknown type 0x15");
    refused_request(msg_m3(rand256()), CodeFormat, "M3 in IDLE");
    refused_request(msg_m4(0), CodeFormat, "RESULT in IDLE");
    m = {TProvReq, 8'h00};
    provision_en = 1'b1;
    refused_request(m, CodeFormat, "P1 of 2 bytes");
    provision_en = 1'b0;
    m = {TChal};
    refused_request(m, CodeFormat, "1-byte 0x11");
    ra = rand128();
    rh = rand128();
    m  = msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key));
    m.pop_back();
    bad_m3_session(ra, rh, m, CodeFormat, "truncated M3 (32 bytes)");
    ra = rand128();
    rh = rand128();
    m  = msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key));
    m.push_back(8'h00);
    bad_m3_session(ra, rh, m, CodeFormat, "long M3 (34 bytes)");
    ra = rand128();
    rh = rand128();
    m = msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key));
    m[0] = TChal;
    bad_m3_session(ra, rh, m, CodeFormat, "M3 with type 0x11");
    ra = rand128();
    rh = rand128();
    bad_m3_session(ra, rh, msg_m1(rand128()), CodeFormat, "M1 in place of M3");
    check_counters("format");
    good_session(rand128(), rand128(), "good after the format cases");
    check_counters("format, then good");
  endtask

  // MSG_TIMEOUT in RX and in TX_WAIT, RNG_TIMEOUT in RNG.
  task automatic test_timeout();
    int unsigned lat, start, took;
    bit [127:0] ra, rh;
    enable_head(32'd3000);
    wr(AdrRngTimeout, 32'd200);
    load_head_key(rand256());
    // RX: no M3.
    ra = rand128();
    rh = rand128();
    begin_session(ra, rh, "timeout in RX", lat);
    wait_tx_strobe();
    start = tx_done_cycles[$];
    wait_idle(CodeTimeoutMsg, "timeout in RX", 10000);
    took = irq_rise_cycle - start;
    if (took < 3000 || took > 3000 + 16)
      fail($sformatf("RX timeout after %0d cycles (MSG_TIMEOUT 3000)", took));
    $display("timeout in RX: END %0d cycles after the M2 strobe", took);
    expect_end(CodeTimeoutMsg);
    expect_no_tx(50, "timeout in RX");
    expect_no_sk("timeout in RX");
    // TX_WAIT: the strobe of M2 withheld.
    @(negedge clk);
    tx_hold_done = 1'b1;
    begin_session(rand128(), rand128(), "timeout in TX_WAIT", lat);
    start = cycle;
    wait_idle(CodeTimeoutMsg, "timeout in TX_WAIT", 10000);
    expect_end(CodeTimeoutMsg);
    // The late strobe comes in IDLE and is ignored.
    @(negedge clk);
    tx_hold_done = 1'b0;
    repeat (100) @(negedge clk);
    wait_idle(CodeTimeoutMsg, "late strobe in IDLE");
    // RNG: no rng data.
    @(negedge clk);
    rng_stall = 1'b1;
    send(msg_m1(rand128()));
    wait_taken(rx_taken + 1);
    wait_idle(CodeTimeoutRng, "timeout in RNG", 5000);
    expect_end(CodeTimeoutRng);
    expect_no_tx(100, "timeout in RNG");
    rng_q.delete();
    @(negedge clk);
    rng_stall = 1'b0;
    expect_rd(AdrConsec, exp_consec, "CONSEC after three timeouts");
    // The third counting failure started a lockout at the reset limits.
    expect_rd(AdrLockLeft, auth_dpi_lock_ticks(3, 3, 256, 6), "LOCK_LEFT after three timeouts");
    check_counters("timeouts");
  endtask

  // Link status not 0 for M2 and for RESULT(0); a refusal's failed status.
  task automatic test_link();
    int unsigned lat, first;
    bit [31:0] st;
    bit [127:0] ra, rh;
    enable_head();
    set_lock_cfg(100, 6, 256);
    load_head_key(rand256());
    @(negedge clk);
    tx_status_q.push_back(4'd5);
    begin_session(rand128(), rand128(), "M2 link failure", lat);
    wait_idle(CodeLink, "M2 link failure");
    expect_end(CodeLink);
    rd(AdrStatus, st);
    if (st[19:16] != 4'd5) fail($sformatf("STATUS.LINK_CODE %0d, expected 5", st[19:16]));
    expect_no_tx(50, "after M2 link failure");
    ra = rand128();
    rh = rand128();
    begin_session(ra, rh, "RESULT(0) link failure", lat);
    wait_tx_strobe();
    tx_status_q.push_back(4'd2);
    send(msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key)));
    expect_tx(msg_m4(CodeOk), "RESULT(0) link failure: M4", first);
    wait_idle(CodeLink, "RESULT(0) link failure");
    expect_end(CodeLink);
    expect_no_sk("RESULT(0) not acknowledged");
    rd(AdrStatus, st);
    if (st[19:16] != 4'd2) fail($sformatf("STATUS.LINK_CODE %0d, expected 2", st[19:16]));
    // A refusal ends with its own code whatever the link says.
    @(negedge clk);
    tx_status_q.push_back(4'd3);
    refused_request({TChal}, CodeFormat, "refusal with a link failure");
    good_session(rand128(), rand128(), "good after link failures");
    check_counters("link");
  endtask

  // alarm_i (sel 0) or selftest_fail_i (sel 1): in IDLE at a request, in a
  // session, and its zeroization of K and the session key port.
  task automatic test_alarm(input bit sel);
    int code = sel ? CodeSelftest : CodeAlarm;
    string name = sel ? "selftest_fail_i" : "alarm_i";
    int unsigned lat;
    bit [127:0] ra, rh;
    enable_head();
    load_head_key(rand256());
    // Row 1 / 2: request refused with the code; K zeroized.
    @(negedge clk);
    if (sel) selftest_fail = 1'b1;
    else alarm = 1'b1;
    refused_request(msg_m1(rand128()), code, {name, " at a request"});
    expect_status_bit(1, 1'b0, {name, ": KEY_LOADED"});
    // A key on the port is not taken while it is high.
    @(negedge clk);
    key_offer_value = rand256();
    key_offer = 1'b1;
    repeat (100) @(negedge clk);
    if (key_valid !== 1'b1) fail({"key taken while ", name, " high"});
    @(negedge clk);
    alarm = 1'b0;
    selftest_fail = 1'b0;
    head_key = key_offer_value;
    repeat (400) @(negedge clk);
    expect_status_bit(1, 1'b1, {name, " low: key taken"});
    // In a session (RX step): end with the code, no message, K zeroized.
    ra = rand128();
    rh = rand128();
    begin_session(ra, rh, {name, " in a session"}, lat);
    repeat (30) @(negedge clk);
    if (sel) selftest_fail = 1'b1;
    else alarm = 1'b1;
    repeat (3) @(negedge clk);
    alarm = 1'b0;
    selftest_fail = 1'b0;
    wait_idle(code, {name, " in a session"});
    expect_end(code);
    expect_no_tx(100, {name, " in a session"});
    expect_status_bit(1, 1'b0, {name, " in a session: KEY_LOADED"});
    // No K: NOKEY.
    refused_request(msg_m1(rand128()), CodeNokey, {name, ": then NOKEY"});
    // A session key in the port is cleared by the level.
    load_head_key(rand256());
    good_session(rand128(), rand128(), {name, ": good session"});
    ra = rand128();
    rh = rand128();
    begin_session(ra, rh, {name, ": session with SK kept"}, lat);
    send(msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key)));
    begin
      int unsigned first;
      expect_tx(msg_m4(CodeOk), {name, ": M4"}, first);
    end
    wait_idle(CodeOk, {name, ": session with SK kept"});
    expect_end(CodeOk);
    if (sk_valid !== 1'b1) fail({name, ": SK not held"});
    @(negedge clk);
    if (sel) selftest_fail = 1'b1;
    else alarm = 1'b1;
    repeat (2) @(negedge clk);
    expect_no_sk({name, " high clears the session key port"});
    alarm = 1'b0;
    selftest_fail = 1'b0;
    // Alarm and self-test together: row 1 first.
    load_head_key(rand256());
    @(negedge clk);
    alarm = 1'b1;
    selftest_fail = 1'b1;
    refused_request(msg_m1(rand128()), CodeAlarm, "both high: ALARM first");
    alarm = 1'b0;
    selftest_fail = 1'b0;
    check_counters(name);
  endtask

  // PROVISION with provision_en_i low (refused, counts) and high (P2).
  task automatic test_provision();
    bytes_t want;
    int unsigned first;
    enable_head();
    set_lock_cfg(100, 6, 256);
    refused_request({TProvReq}, CodeProvDenied, "P1 with no key, provision_en_i low");
    @(negedge clk);
    provision_en = 1'b1;
    refused_request({TProvReq}, CodeNokey, "P1 with no key, provision_en_i high");
    load_head_key(rand256());
    send({TProvReq});
    want = {TProvKey, vec_bytes(256'(head_id), 8), vec_bytes(head_key, 32)};
    expect_tx(want, "P2", first);
    wait_idle(CodeOk, "P2");
    expect_end(CodeOk, 1'b1);
    check_counters("provisioning");
    expect_status_bit(1, 1'b1, "K kept after P2");
    // A failed P2 ends LINK.
    @(negedge clk);
    tx_status_q.push_back(4'd4);
    send({TProvReq});
    expect_tx(want, "P2 with a link failure", first);
    wait_idle(CodeLink, "P2 with a link failure");
    expect_end(CodeLink);
    @(negedge clk);
    provision_en = 1'b0;
    refused_request({TProvReq}, CodeProvDenied, "P1, provision_en_i low");
    check_counters("provision denied");
    good_session(rand128(), rand128(), "good after provisioning");
    check_counters("provision, then good");
  endtask

  // Lockout at FAIL_LIMIT, its length doubling up to LOCK_SHIFT_MAX, its end
  // by time, LOCKED refusals that do not count, K zeroized; then the reset
  // values (256 ticks) and a reset that ends a lockout.
  task automatic test_lockout();
    bit [31:0] v;
    int unsigned start, ended;
    enable_head();
    set_lock_cfg(2, 1, 1);
    load_head_key(rand256());
    for (int n = 1; n <= 2; n++) begin
      bit [127:0] ra = rand128();
      bit [127:0] rh = rand128();
      bad_m3_session(ra, rh, msg_m3(rand256()), CodeMac, $sformatf("failure %0d", n));
    end
    start = tx_done_cycles[$];
    expect_rd(AdrLockLeft, exp_lock_left, "LOCK_LEFT at the lockout");
    if (exp_lock_left != 1) fail("model: first lockout of 1 tick expected");
    expect_status_bit(3, 1'b1, "STATUS.LOCKED");
    expect_status_bit(1, 1'b0, "K zeroized at the lockout");
    rd(AdrIrqStatus, v);
    if (v[3] !== 1'b1) fail("IRQ LOCK not set");
    check_counters("lockout");
    // Ends by time: LOCK_LEFT counts one tick of 1,024 cycles.
    do begin
      rd(AdrLockLeft, v);
    end while (v != 0 && cycle - start < 4 * TickCycles);
    ended = cycle;
    if (ended - start < TickCycles - 64 || ended - start > TickCycles + 64)
      fail($sformatf("lockout of 1 tick ended %0d cycles after the END", ended - start));
    expect_status_bit(3, 1'b0, "STATUS.LOCKED after the lockout");
    refused_request(msg_m1(rand128()), CodeNokey, "after the lockout: NOKEY");
    load_head_key(rand256());
    // CONSEC is 2: the next failure locks for 2 ticks; LOCKED requests do
    // not count; a FORMAT in the lockout replaces LOCK_LEFT.
    bad_m3_session(rand128(), rand128(), msg_m3(rand256()), CodeMac, "failure 3");
    expect_rd(AdrLockLeft, exp_lock_left, "LOCK_LEFT after failure 3");
    if (exp_lock_left != 2) fail("model: 2 ticks expected");
    refused_request(msg_m1(rand128()), CodeLocked, "M1 in the lockout");
    refused_request({TProvReq}, CodeLocked, "P1 in the lockout");
    check_counters("LOCKED refusals");
    refused_request({TChal}, CodeFormat, "malformed in the lockout");
    rd(AdrLockLeft, v);
    if (v != exp_lock_left)
      fail($sformatf("LOCK_LEFT %0d after a failure in the lockout, model %0d", v, exp_lock_left));
    check_counters("failure in the lockout");
    // Wait the lockout out, new key, a good session clears CONSEC.
    start = cycle;
    do begin
      repeat (50) @(negedge clk);
      rd(AdrLockLeft, v);
    end while (v != 0 && cycle - start < 8 * TickCycles);
    if (v != 0) fail("lockout of 2 ticks did not end");
    load_head_key(rand256());
    good_session(rand128(), rand128(), "good after the lockouts");
    check_counters("CONSEC cleared");
    // Reset values: the third failure locks for LOCK_BASE = 256 ticks.
    bench_reset();
    enable_head();
    load_head_key(rand256());
    for (int n = 1; n <= 3; n++)
      bad_m3_session(rand128(), rand128(), msg_m3(rand256()), CodeMac, $sformatf(
                     "reset limits, failure %0d", n));
    expect_rd(AdrLockLeft, 32'd256, "LOCK_LEFT at the reset values");
    if (exp_lock_left != 256) fail("model: 256 ticks expected");
    check_counters("reset limits lockout");
    // Only time or reset ends it: CLEAR does not.
    wr(AdrCtrl, 32'h10);
    repeat (4) @(negedge clk);
    expect_status_bit(3, 1'b1, "LOCKED after CLEAR");
    bench_reset();
    expect_rd(AdrLockLeft, 32'd0, "LOCK_LEFT after reset");
    expect_status_bit(3, 1'b0, "LOCKED after reset");
  endtask

  // CTRL.ABORT and CTRL.CLEAR in a session; reset in a session.
  task automatic test_abort();
    int unsigned lat;
    enable_head();
    load_head_key(rand256());
    begin_session(rand128(), rand128(), "abort", lat);
    wr(AdrCtrl, 32'h8);
    wait_idle(CodeAbort, "ABORT");
    expect_end(CodeAbort);
    expect_no_tx(50, "ABORT");
    expect_status_bit(1, 1'b1, "K kept after ABORT");
    good_session(rand128(), rand128(), "good after ABORT");
    begin_session(rand128(), rand128(), "clear", lat);
    wr(AdrCtrl, 32'h10);
    wait_idle(CodeAbort, "CLEAR");
    expect_end(CodeAbort);
    expect_status_bit(1, 1'b0, "K zeroized by CLEAR");
    check_counters("abort and clear");
    // Reset in the RX step: everything at its reset value, EN 0.
    load_head_key(rand256());
    begin_session(rand128(), rand128(), "reset in a session", lat);
    bench_reset();
    expect_status_bit(1, 1'b0, "KEY_LOADED after reset");
    expect_no_sk("after reset");
    check_counters("after reset");
    send(msg_m1(rand128()));
    repeat (100) @(negedge clk);
    if (rx_queue.size() != 0 || lnk_rx_valid !== 1'b1) fail("bench: M1 not offered");
    enable_head();
    begin
      int unsigned first;
      expect_tx(msg_m4(CodeNokey), "M1 after reset and enable: NOKEY", first);
      wait_idle(CodeNokey, "M1 after reset and enable");
    end
  endtask

  // ------------------------------------------------------------ phases
  // The steps of a session, a refusal and a P2 in which an event (ABORT,
  // CLEAR, reset, alarm_i, selftest_fail_i) is applied.
  localparam int StIdle = 0;
  localparam int StDecide = 1;
  localparam int StRng = 2;
  localparam int StTx = 3;
  localparam int StTxWait = 4;
  localparam int StRx = 5;
  localparam int StMid = 7;
  localparam int StMac = 8;
  localparam int StCmp = 9;

  localparam int PhRxM1Part = 0;
  localparam int PhDecideM1 = 1;
  localparam int PhRng = 2;
  localparam int PhMid = 3;
  localparam int PhMacTh = 4;
  localparam int PhTxM2 = 5;
  localparam int PhTxWaitM2 = 6;
  localparam int PhRxM3 = 7;
  localparam int PhRxM3Part = 8;
  localparam int PhDecideM3 = 9;
  localparam int PhMacTa = 10;
  localparam int PhCmp = 11;
  localparam int PhTxM4 = 12;
  localparam int PhTxWaitM4 = 13;
  localparam int PhMacSk = 14;
  localparam int PhTxRefusal = 15;
  localparam int PhTxWaitRefusal = 16;
  localparam int PhTxP2 = 17;
  localparam int PhTxWaitP2 = 18;
  localparam int PhCount = 19;

  localparam int EvAbort = 0;
  localparam int EvClear = 1;
  localparam int EvReset = 2;
  localparam int EvAlarm = 3;
  localparam int EvSelftest = 4;

  function automatic string ph_name(input int ph);
    case (ph)
      PhRxM1Part: return "IDLE with 8 of 17 bytes of M1";
      PhDecideM1: return "DECIDE on M1";
      PhRng: return "RNG (two of four words)";
      PhMid: return "MID (key load running)";
      PhMacTh: return "MAC T_H";
      PhTxM2: return "TX of M2 (20 of 57 bytes)";
      PhTxWaitM2: return "TX_WAIT of M2";
      PhRxM3: return "RX before M3";
      PhRxM3Part: return "RX with 10 of 33 bytes of M3";
      PhDecideM3: return "DECIDE on M3";
      PhMacTa: return "MAC T_A'";
      PhCmp: return "CMP";
      PhTxM4: return "TX of RESULT(0) (1 of 2 bytes)";
      PhTxWaitM4: return "TX_WAIT of RESULT(0)";
      PhMacSk: return "MAC SK";
      PhTxRefusal: return "TX of RESULT(FORMAT) (1 of 2 bytes)";
      PhTxWaitRefusal: return "TX_WAIT of RESULT(FORMAT)";
      PhTxP2: return "TX of P2 (10 of 41 bytes)";
      PhTxWaitP2: return "TX_WAIT of P2";
      default: return "?";
    endcase
  endfunction

  function automatic int ph_state(input int ph);
    case (ph)
      PhRxM1Part: return StIdle;
      PhDecideM1, PhDecideM3: return StDecide;
      PhRng: return StRng;
      PhMid: return StMid;
      PhMacTh, PhMacTa, PhMacSk: return StMac;
      PhTxM2, PhTxM4, PhTxRefusal, PhTxP2: return StTx;
      PhTxWaitM2, PhTxWaitM4, PhTxWaitRefusal, PhTxWaitP2: return StTxWait;
      PhRxM3, PhRxM3Part: return StRx;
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

  // Waits at falling edges for the step, or (early, a CTRL write that acts
  // one cycle after its acceptance) for the cycle before a one-cycle step.
  task automatic wait_pre(input int ph, input bit early, input string what);
    if (!early || !(ph_state(ph) inside {StDecide, StCmp})) begin
      wait_state(ph_state(ph), what);
      return;
    end
    if (ph == PhCmp) begin
      wait_state(StMac, what);
      while (!(dut_state == 5'(StMac) && dut_mac_done)) @(negedge clk);
    end else begin
      int unsigned start = cycle;
      @(negedge clk);
      while (!(lnk_rx_valid && lnk_rx_ready && lnk_rx_last) && cycle - start < 20000)
      @(negedge clk);
    end
  endtask

  bit [127:0] ph_ra, ph_rh;

  // Runs a request into the phase; returns at the falling edge where the
  // event is to be applied.
  task automatic reach_phase(input int ph, input bit early);
    string what = ph_name(ph);
    int unsigned lat;
    ph_ra = rand128();
    ph_rh = rand128();
    case (ph)
      PhRxM1Part: begin
        push_nonce(ph_rh);
        rx_hold_at = 8;
        send(msg_m1(ph_ra));
        while (!(rx_active && rx_pos == 8)) @(negedge clk);
        repeat (3) @(negedge clk);
      end
      PhDecideM1, PhMacTh: begin
        push_nonce(ph_rh);
        send(msg_m1(ph_ra));
        wait_pre(ph, early, what);
        if (ph == PhMacTh) repeat (20) @(negedge clk);
      end
      PhRng: begin
        @(negedge clk);
        rng_q.push_back(ph_rh[127:96]);
        rng_q.push_back(ph_rh[95:64]);
        send(msg_m1(ph_ra));
        wait_pre(ph, early, what);
      end
      PhMid: begin
        offer_head_key(rand256());
        push_nonce(ph_rh);
        send(msg_m1(ph_ra));
        wait_pre(ph, early, what);
      end
      PhTxM2, PhTxWaitM2: begin
        @(negedge clk);
        if (ph == PhTxM2) tx_stall_at = 20;
        else tx_hold_done = 1'b1;
        push_nonce(ph_rh);
        send(msg_m1(ph_ra));
        wait_pre(ph, early, what);
        if (ph == PhTxM2) while (tx_cur.size() != 20) @(negedge clk);
      end
      PhTxRefusal, PhTxWaitRefusal, PhTxP2, PhTxWaitP2: begin
        bit p2 = (ph == PhTxP2 || ph == PhTxWaitP2);
        @(negedge clk);
        if (ph == PhTxRefusal) tx_stall_at = 1;
        else if (ph == PhTxP2) tx_stall_at = 10;
        else tx_hold_done = 1'b1;
        provision_en = p2;
        send(p2 ? {TProvReq} : {TChal});
        wait_pre(ph, early, what);
        if (tx_stall_at > 0) while (tx_cur.size() != tx_stall_at) @(negedge clk);
      end
      default: begin
        // Phases after M2.
        begin_session(ph_ra, ph_rh, what, lat);
        wait_tx_strobe();
        if (ph == PhRxM3) begin
          wait_pre(ph, early, what);
          repeat (5) @(negedge clk);
          return;
        end
        if (ph == PhRxM3Part) rx_hold_at = 10;
        if (ph == PhTxM4) tx_stall_at = 1;
        if (ph == PhTxWaitM4) tx_hold_done = 1'b1;
        send(msg_m3(mac_of(8'hD2, ph_rh, ph_ra, head_id, head_key)));
        case (ph)
          PhRxM3Part: begin
            while (!(rx_active && rx_pos == 10)) @(negedge clk);
            repeat (3) @(negedge clk);
          end
          PhMacTa: begin
            wait_pre(ph, early, what);
            repeat (20) @(negedge clk);
          end
          PhTxM4: begin
            wait_pre(ph, early, what);
            while (tx_cur.size() != 1) @(negedge clk);
          end
          PhMacSk: begin
            int unsigned first;
            expect_tx(msg_m4(CodeOk), {what, ": M4"}, first);
            wait_pre(ph, early, what);
            repeat (20) @(negedge clk);
          end
          default: wait_pre(ph, early, what);
        endcase
      end
    endcase
  endtask

  task automatic apply_event(input int ev, output int act_state);
    bit [31:0] rdata;
    bit err;
    case (ev)
      EvAbort, EvClear: begin
        wb_access_now(1'b1, AdrCtrl, ev == EvAbort ? 32'h8 : 32'h10, 4'hF, rdata, err);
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

  // The event in every phase. ABORT, CLEAR, alarm_i, selftest_fail_i end a
  // session with their code and no further message (section 7.4), but a
  // refusal being sent is finished under an alarm (section 7.2) and a
  // request in DECIDE answers the alarm with its own refusal; an alarm while
  // M1 is arriving in IDLE zeroizes K, so M1 is refused with NOKEY. Reset:
  // every register at its reset value. Then a good session.
  task automatic test_phases(input int ev);
    bit early = (ev == EvAbort || ev == EvClear);
    bit pin = (ev == EvAlarm || ev == EvSelftest);
    int ev_code = ev == EvAlarm ? CodeAlarm : ev == EvSelftest ? CodeSelftest : CodeAbort;
    enable_head();
    set_lock_cfg(200, 6, 256);
    load_head_key(rand256());
    for (int ph = 0; ph < PhCount; ph++) begin
      string what = $sformatf("%s in %s", ev_name(ev), ph_name(ph));
      int act, code;
      int unsigned bytes, first;
      bit has_msg = 1'b0;
      bit keep_key = (ev == EvAbort);
      bytes_t want;
      // ABORT and CLEAR act outside IDLE only.
      if (early && ph == PhRxM1Part) continue;
      code = ev_code;
      if (pin && ph == PhRxM1Part) code = CodeNokey;
      if (pin && (ph == PhTxRefusal || ph == PhTxWaitRefusal)) code = CodeFormat;
      // A RESULT cut with its last byte held is sent whole (section 7.6).
      has_msg = (pin && (ph == PhRxM1Part || ph == PhDecideM1 || ph == PhTxWaitRefusal)) ||
          (ev != EvReset && (ph == PhTxM4 || ph == PhTxRefusal));
      if (ph == PhTxM4) want = msg_m4(CodeOk);
      else if (ph == PhTxRefusal || ph == PhTxWaitRefusal) want = msg_m4(CodeFormat);
      else want = msg_m4(code);
      reach_phase(ph, early);
      if (!has_msg || ph == PhDecideM1 || ph == PhRxM1Part) begin
        tx_msgs.delete();
        tx_first_cycles.delete();
      end
      apply_event(ev, act);
      bytes = tx_bytes;
      tx_hold_done = 1'b0;
      // The rest of a message still arriving (M3 held at byte 10, M1 in
      // IDLE) is delivered once the hold below is released, as a link keeps
      // a delivered message offered until taken (link specification 4.1);
      // the head drops the rest of the M3 that the END cut (section 7.4),
      // and an alarm does not stop M1 in IDLE. Reset empties the bench link.
      if (act != ph_state(ph))
        fail($sformatf("%s: bench: the event acted in state %0d, not %0d", what, act, ph_state(ph)
             ));
      tx_stall_at = -1;
      rx_hold_at  = -1;
      rng_q.delete();
      if (ev == EvReset) begin
        repeat (2) @(negedge clk);
        if (tx_msgs.size() != 0 || tx_cur.size() != 0) fail({what, ": bench link not reset"});
        expect_rd(AdrStatus, 32'h0, {what, ": STATUS after reset"});
        expect_rd(AdrConfig, 32'h0, {what, ": CONFIG after reset"});
        expect_rd(AdrMsgTimeout, 32'h0010_0000, {what, ": MSG_TIMEOUT after reset"});
        expect_rd(AdrLockCfg, 32'h0100_0603, {what, ": LOCK_CFG after reset"});
        expect_rd(AdrIrqStatus, 32'h0, {what, ": IRQ_STATUS after reset"});
        expect_rd(AdrIrqEnable, 32'h0, {what, ": IRQ_ENABLE after reset"});
        expect_rd(AdrLockLeft, 32'h0, {what, ": LOCK_LEFT after reset"});
        if (key_ack !== 1'b0 || rng_ready !== 1'b0 || lnk_tx_valid !== 1'b0 || irq !== 1'b0)
          fail({what, ": an output not at its reset value"});
        enable_head();
        set_lock_cfg(200, 6, 256);
      end else begin
        if (has_msg) expect_tx(want, {what, ": the RESULT"}, first);
        if (ph == PhTxM2) begin
          expect_cut(msg_m2(head_id, ph_rh, mac_of(8'hD1, ph_ra, ph_rh, head_id, head_key)), 20,
                     what);
          bytes = tx_bytes;
        end
        if (ph == PhTxP2) begin
          expect_cut({TProvKey, vec_bytes(256'(head_id), 8), vec_bytes(head_key, 32)}, 10, what);
          bytes = tx_bytes;
        end
        if (tx_cur.size() != 0 || tx_cuts.size() != 0) fail({what, ": bytes left on the stream"});
        wait_idle(code, what);
        expect_end(code);
        expect_no_tx(100, what);
        if (!has_msg && tx_bytes != bytes)
          fail($sformatf("%s: %0d bytes sent after the event", what, tx_bytes - bytes));
      end
      expect_no_sk(what);
      if (ev != EvReset) begin
        repeat (150) @(negedge clk);
        expect_status_bit(1, keep_key, {what, ": KEY_LOADED"});
      end
      @(negedge clk);
      tx_hold_done = 1'b0;
      provision_en = 1'b0;
      wait_tx_strobe();
      tx_msgs.delete();
      tx_first_cycles.delete();
      while (rx_active || rx_queue.size() != 0) @(negedge clk);
      repeat (4) @(negedge clk);
      tx_msgs.delete();
      tx_first_cycles.delete();
      check_counters(what);
      if (!keep_key) load_head_key(rand256());
      good_session(rand128(), rand128(), {what, ": good session after"});
      check_counters({what, ": after"});
    end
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

  // ------------------------------------------------------------ rest of a cut M3
  // Section 7.4, last paragraph: an END while a message is being taken drops
  // the rest of it. The link keeps a delivered message's bytes offered until
  // taken (link specification 4.1), so after CTRL.ABORT, CTRL.CLEAR or
  // alarm_i inside M3 the rest of M3 still arrives, one byte per cycle, while
  // the head is back in IDLE with CONFIG.EN 1. It must be taken up to its
  // last byte and dropped: no DECIDE, no message in answer, no rng word
  // drawn, and the event's END the only one (section 7.5 and 9.1: FAIL_COUNT
  // + 1, CONSEC unchanged, ABORT and ALARM not counting). m1_inside: R_H is
  // drawn until byte 'split' of M3 is 0x11, so that with split 16 the 17
  // bytes left read as a well-formed M1.
  localparam int StEnd = 10;

  task automatic m3_rest_case(input int ev, input int split, input bit m1_inside);
    string what = $sformatf("%s after %0d of 33 bytes of M3", ev_name(ev), split);
    int code = (ev == EvAlarm) ? CodeAlarm : CodeAbort;
    // Bytes still to be taken after the cycle in which the event is applied:
    // a CTRL write acts at the edge closing the cycle after its acceptance
    // (section 11.1), alarm_i at the edge closing its own cycle (section
    // 7.4); in RX the stream moves one byte per cycle.
    int lead = (ev == EvAlarm) ? 1 : 2;
    int unsigned lat, taken0, rng0, start, guard;
    bit [127:0] ra, rh;
    bit [31:0] rdata;
    bit err, left_idle;
    bytes_t m3;
    if (m1_inside) what = {what, " (the rest an M1)"};
    ra = rand128();
    do begin
      rh = rand128();
      m3 = msg_m3(mac_of(8'hD2, rh, ra, head_id, head_key));
    end while (m1_inside && m3[split] != TChal);
    // M1 delivered, M2 sent and strobed with status 0, the head in RX.
    begin_session(ra, rh, what, lat);
    wait_tx_strobe();
    wait_state(StRx, what);
    // A spare nonce: an M1 read from the rest would start a session and
    // answer it with an M2; no rng word may be drawn.
    if (m1_inside) push_nonce(rand128());
    rng0   = rng_taken;
    taken0 = rx_taken;
    send(m3);
    while (!(rx_active && rx_pos == split - lead)) @(negedge clk);
    if (ev == EvAlarm) begin
      alarm = 1'b1;
      @(negedge clk);
      alarm = 1'b0;
    end else begin
      wb_access_now(1'b1, AdrCtrl, ev == EvAbort ? 32'h8 : 32'h10, 4'hF, rdata, err);
      if (err) fail({what, ": ERR on the CTRL write"});
    end
    // Confirms where the event acted: the END cycle, 'split' bytes taken.
    guard = 0;
    while (dut_state != 5'(StEnd) && guard++ < 4) @(negedge clk);
    if (dut_state != 5'(StEnd)) fail({what, ": bench: no END after the event"});
    else if (!rx_active || rx_pos != split)
      fail($sformatf("%s: bench: the END came after %0d bytes of M3", what, rx_pos));
    // The rest is taken up to its last byte, IDLE being ready.
    start = cycle;
    while (rx_active && cycle - start < 100) @(negedge clk);
    if (rx_active) fail($sformatf("%s: the rest of M3 not taken (%0d of 33 bytes)", what, rx_pos));
    if (rx_taken != taken0 + 1) fail($sformatf("%s: %0d messages taken", what, rx_taken - taken0));
    // No DECIDE on it: IDLE in the cycles after its last byte.
    left_idle = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (dut_state != 5'(StIdle) && !left_idle) begin
        left_idle = 1'b1;
        fail($sformatf("%s: state %0d after the rest of M3, IDLE expected", what, dut_state));
      end
    end
    wait_idle(code, what);
    expect_end(code);
    expect_no_tx(200, what);
    if (rng_taken != rng0)
      fail($sformatf("%s: %0d rng words drawn after the END", what, rng_taken - rng0));
    rng_q.delete();
    expect_no_sk(what);
    expect_status_bit(1, ev == EvAbort, {what, ": KEY_LOADED"});
    check_counters(what);
    // A fresh session works (CLEAR and alarm_i zeroized K: a new one).
    if (ev != EvAbort) load_head_key(rand256());
    good_session(rand128(), rand128(), {what, ": good session after"});
    check_counters({what, ": after"});
  endtask

  // Splits from the second byte to the last but one.
  task automatic test_m3_rest(input int ev);
    int splits[$] = '{2, 5, 16, 31, 32};
    enable_head();
    set_lock_cfg(255, 6, 256);
    load_head_key(rand256());
    foreach (splits[i]) m3_rest_case(ev, splits[i], 1'b0);
  endtask

  // The 17 bytes after split 16 a well-formed M1, under each event.
  task automatic test_m3_rest_m1();
    enable_head();
    set_lock_cfg(255, 6, 256);
    load_head_key(rand256());
    m3_rest_case(EvAbort, 16, 1'b1);
    m3_rest_case(EvClear, 16, 1'b1);
    m3_rest_case(EvAlarm, 16, 1'b1);
  endtask

  // CONSEC saturating at 255 (FAIL_LIMIT 255); the 32-bit counters
  // saturating at all-ones from a preloaded value.
  task automatic test_saturate();
    bit [31:0] v;
    enable_head();
    set_lock_cfg(255, 0, 1);
    load_head_key(rand256());
    tx_done_delay = 2;
    for (int n = 1; n <= 254; n++)
      refused_request({TChal}, CodeFormat, $sformatf("failure %0d", n));
    check_counters("254 failures");
    expect_status_bit(3, 1'b0, "no lockout at 254 failures");
    refused_request({TChal}, CodeFormat, "failure 255");
    check_counters("255 failures");
    expect_status_bit(3, 1'b1, "lockout at failure 255");
    expect_rd(AdrLockLeft, 32'd1, "LOCK_LEFT at failure 255");
    // A malformed message in the lockout counts (FORMAT, not LOCKED).
    refused_request({TChal}, CodeFormat, "failure 256");
    if (exp_consec != 255) fail("model: CONSEC 255 expected");
    check_counters("256 failures: CONSEC saturated");
    expect_rd(AdrLockLeft, 32'd1, "LOCK_LEFT after failure 256");
    do begin
      repeat (50) @(negedge clk);
      rd(AdrLockLeft, v);
    end while (v != 0);
    // The 32-bit counters one below all-ones, preloaded through the
    // hierarchy (2^32 sessions are out of reach), then counted.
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
    set_lock_cfg(1, 0, 1);
    @(negedge clk);
    provision_en = 1'b1;
    for (int i = 0; i < 3; i++) begin
      bytes_t want;
      int unsigned first;
      load_head_key(rand256());
      good_session(rand128(), rand128(), $sformatf("good at saturation %0d", i));
      send({TProvReq});
      want = {TProvKey, vec_bytes(256'(head_id), 8), vec_bytes(head_key, 32)};
      expect_tx(want, $sformatf("P2 at saturation %0d", i), first);
      wait_idle(CodeOk, "P2 at saturation");
      expect_end(CodeOk, 1'b1);
      refused_request({TChal}, CodeFormat, $sformatf("failure at saturation %0d", i));
      check_counters($sformatf("saturation %0d", i));
      do begin
        repeat (50) @(negedge clk);
        rd(AdrLockLeft, v);
      end while (v != 0);
    end
    provision_en = 1'b0;
    expect_rd(AdrOkCount, 32'hFFFF_FFFF, "OK_COUNT saturated");
    expect_rd(AdrFailCount, 32'hFFFF_FFFF, "FAIL_COUNT saturated");
    expect_rd(AdrLockCount, 32'hFFFF_FFFF, "LOCK_COUNT saturated");
    expect_rd(AdrProvCount, 32'hFFFF_FFFF, "PROV_COUNT saturated");
  endtask

  // The lockout length doubling up to LOCK_SHIFT_MAX: malformed messages
  // (counting failures, also during a lockout, each replacing LOCK_LEFT);
  // LOCKED requests between them not counting; then the largest settings
  // (LOCK_SHIFT_MAX 15, LOCK_BASE 0xffff) up to the bound, and the countdown.
  task automatic test_lockout_bound();
    bit [31:0] v, w;
    enable_head();
    tx_done_delay = 2;
    set_lock_cfg(2, 3, 1);
    load_head_key(rand256());
    for (int n = 1; n <= 8; n++) begin
      refused_request({TChal}, CodeFormat, $sformatf("failure %0d", n));
      expect_rd(AdrConsec, n, $sformatf("CONSEC after failure %0d", n));
      expect_rd(AdrLockLeft, n < 2 ? 0 : exp_lock_left, $sformatf("LOCK_LEFT after failure %0d", n
                ));
      if (n >= 2 && exp_lock_left != (1 << (n - 2 > 3 ? 3 : n - 2)))
        fail($sformatf("model: %0d ticks after failure %0d", exp_lock_left, n));
      if (n >= 2) refused_request(msg_m1(rand128()), CodeLocked, $sformatf("M1 in lockout %0d", n));
      check_counters($sformatf("lockout %0d", n));
    end
    bench_reset();
    enable_head();
    tx_done_delay = 2;
    set_lock_cfg(1, 15, 16'hFFFF);
    for (int n = 1; n <= 18; n++) begin
      int unsigned want = 32'hFFFF << (n - 1 > 15 ? 15 : n - 1);
      refused_request({TChal}, CodeFormat, $sformatf("large failure %0d", n));
      if (exp_lock_left != want)
        fail($sformatf("model: %0d ticks, expected %0d", exp_lock_left, want));
      expect_rd(AdrLockLeft, want, $sformatf("LOCK_LEFT after large failure %0d", n));
    end
    check_counters("largest lockout");
    rd(AdrLockLeft, v);
    repeat (3 * TickCycles) @(negedge clk);
    rd(AdrLockLeft, w);
    if (v - w < 2 || v - w > 4)
      fail($sformatf("LOCK_LEFT went from %0d to %0d in 3,072 cycles", v, w));
    bench_reset();
    expect_rd(AdrLockLeft, 32'd0, "LOCK_LEFT after reset");
  endtask

  initial begin
    string test;
    int unsigned seed;
    int count;
    if (!$value$plusargs("test=%s", test)) test = "good";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("count=%d", count)) count = 8;
    rng_gaps = $test$plusargs("rng_gaps");
    head_id  = 64'h0123456789abcdef;
    if (test != "good") head_id = {$urandom, $urandom};
    id_h = head_id;
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    wb_we = 1'b0;
    wb_adr = '0;
    wb_wdat = '0;
    wb_sel = '0;
    alarm = 1'b0;
    selftest_fail = 1'b0;
    provision_en = 1'b0;
    sk_ack = 1'b0;
    rst_n = 1'b0;
    bench_reset();
    case (test)
      "regs": test_regs();
      "good": test_good(count);
      "counterfeit": test_counterfeit(count);
      "replay": test_replay(count);
      "tamper": test_tamper(count);
      "format": test_format();
      "timeout": test_timeout();
      "link": test_link();
      "alarm": test_alarm(1'b0);
      "selftest": test_alarm(1'b1);
      "provision": test_provision();
      "lockout": test_lockout();
      "abort": test_abort();
      "abort_phases": test_phases(EvAbort);
      "clear_phases": test_phases(EvClear);
      "reset_phases": test_phases(EvReset);
      "alarm_phases": test_phases(EvAlarm);
      "selftest_phases": test_phases(EvSelftest);
      "saturate": test_saturate();
      "lockout_bound": test_lockout_bound();
      "m3_rest_abort": test_m3_rest(EvAbort);
      "m3_rest_clear": test_m3_rest(EvClear);
      "m3_rest_alarm": test_m3_rest(EvAlarm);
      "m3_rest_m1": test_m3_rest_m1();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (test == "good" && !rng_gaps) begin
      $display("MEASURE auth_head_m1_to_m2_cycles %0d (target %0d, key loaded)", worst_m1m2,
               TargetM1M2);
      $display("MEASURE auth_head_m1_to_m2_key_loading_cycles %0d (target %0d)",
               worst_m1m2_loading, TargetM1M2);
      $display("MEASURE auth_head_m3_to_m4_cycles %0d (target %0d)", worst_m3m4, TargetM3M4);
      if (worst_m1m2 > TargetM1M2 || worst_m1m2_loading > TargetM1M2)
        fail("M1 to M2 latency above the target");
      if (worst_m3m4 > TargetM3M4) fail("M3 to M4 latency above the target");
      if (sessions_ok == 0) fail("no good session");
    end
    $display("%0d good sessions, %0d failures ended", sessions_ok, exp_fail);
    `TB_FINISH
  end
endmodule
