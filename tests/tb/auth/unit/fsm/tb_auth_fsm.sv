// Unit bench of the puf_auth protocol sequencer puf_auth_fsm alone, in the
// role given by ROLE (authentication specification sections 5, 7, 9, 10, 13,
// 16.2). The bench plays the CSR configuration and CTRL strobes, the lockout
// unit's outputs, the link's client streams and strobes, the rng stream, the
// key port and key register, and the HMAC engine, which answers each MAC
// request with the C reference's HMAC (auth_dpi_mac) after a bench-chosen
// delay. Expected messages are built from section 5 and the reference.
`timescale 1ns / 1ps
`include "tb_common.svh"

module tb_auth_fsm #(
    parameter int unsigned ROLE = 0
);
  import puf_auth_pkg::*;
  import "DPI-C" function void auth_dpi_mac(
    input int domain,
    input bit [127:0] f1,
    input bit [127:0] f2,
    input bit [63:0] id_h,
    input bit [255:0] key,
    output bit [255:0] mac
  );

  typedef byte unsigned bytes_t[$];

  typedef struct {
    bit [7:0] domain;
    bit [127:0] first;
    bit [127:0] second;
    bit [63:0] id;
    int unsigned cycle;
  } mac_req_t;

  typedef struct {
    int code;
    bit prov;
    int unsigned cycle;
    bit key_zeroize;
    bit sk_clear;
    bit lock_start;
  } end_t;

  localparam bit IsArm = (ROLE == 1);
  // Section 13: HEAD M1 to M2 and M3 to M4, table values and budgets.
  localparam int unsigned TableM1M2 = 144;
  localparam int unsigned TableM3M4 = 140;
  localparam int unsigned BudgetM1M2 = 400;
  localparam int unsigned BudgetM3M4 = 300;
  // Section 13: key load midstates valid at s+137, MAC done at s+136.
  localparam int unsigned LoadCycles = 137;
  localparam int unsigned MacCycles = 136;
  localparam int unsigned CutBytes = 256;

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

  // Events of section 7.4.
  localparam int EvAlarm = 0;
  localparam int EvSelftest = 1;
  localparam int EvAbort = 2;
  localparam int EvClear = 3;

  logic                              clk = 1'b0;
  logic                              rst_n;
  auth_cfg_t                         cfg;
  auth_fsm_status_t                  status;
  logic             [   AU_ID_W-1:0] csr_id_h;
  logic             [  AU_KEY_W-1:0] csr_prov_key;
  logic                              lock_locked;
  logic                              lock_start;
  logic                              tx_valid;
  logic                              tx_ready;
  logic             [           7:0] tx_data;
  logic                              tx_last;
  logic                              tx_done;
  logic             [           3:0] tx_status;
  logic                              rx_valid;
  logic                              rx_ready;
  logic             [           7:0] rx_data;
  logic                              rx_last;
  logic                              key_valid;
  logic             [  AU_KEY_W-1:0] key_port;
  logic                              key_ack;
  logic                              key_take;
  logic                              key_zeroize;
  logic                              kreg_present;
  logic             [  AU_KEY_W-1:0] kreg_key;
  logic                              rng_valid;
  logic                              rng_ready;
  logic             [ AU_WORD_W-1:0] rng_data;
  logic                              alarm;
  logic                              selftest_fail;
  logic                              provision_en;
  logic             [   AU_ID_W-1:0] id_h;
  logic                              hm_key_load;
  logic                              hm_mac_start;
  logic             [           7:0] hm_domain;
  logic             [AU_NONCE_W-1:0] hm_first;
  logic             [AU_NONCE_W-1:0] hm_second;
  logic             [   AU_ID_W-1:0] hm_id;
  logic                              hm_session_zeroize;
  logic                              hm_busy;
  logic                              hm_mid_valid;
  logic                              hm_done;
  logic             [  AU_KEY_W-1:0] hm_mac;
  logic                              sk_load;
  logic                              sk_clear;

  int unsigned                       cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  `TB_FAIL_DECL(cycle, 20)
  `TB_WATCHDOG(clk, 8_000_000)

  puf_auth_fsm #(
      .ROLE(ROLE)
  ) u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .csr_fsm_cfg_i             (cfg),
      .fsm_csr_status_o          (status),
      .fsm_csr_id_h_o            (csr_id_h),
      .fsm_csr_prov_key_o        (csr_prov_key),
      .lock_fsm_locked_i         (lock_locked),
      .lock_fsm_start_i          (lock_start),
      .lnk_tx_valid_o            (tx_valid),
      .lnk_tx_ready_i            (tx_ready),
      .lnk_tx_data_o             (tx_data),
      .lnk_tx_last_o             (tx_last),
      .lnk_tx_done_i             (tx_done),
      .lnk_tx_status_i           (tx_status),
      .lnk_rx_valid_i            (rx_valid),
      .lnk_rx_ready_o            (rx_ready),
      .lnk_rx_data_i             (rx_data),
      .lnk_rx_last_i             (rx_last),
      .key_valid_i               (key_valid),
      .key_ack_o                 (key_ack),
      .fsm_key_take_o            (key_take),
      .fsm_key_zeroize_o         (key_zeroize),
      .keyreg_fsm_present_i      (kreg_present),
      .keyreg_fsm_key_i          (kreg_key),
      .rng_valid_i               (rng_valid),
      .rng_ready_o               (rng_ready),
      .rng_data_i                (rng_data),
      .alarm_i                   (alarm),
      .selftest_fail_i           (selftest_fail),
      .provision_en_i            (provision_en),
      .id_h_i                    (id_h),
      .fsm_hmac_key_load_o       (hm_key_load),
      .fsm_hmac_mac_start_o      (hm_mac_start),
      .fsm_hmac_domain_o         (hm_domain),
      .fsm_hmac_first_o          (hm_first),
      .fsm_hmac_second_o         (hm_second),
      .fsm_hmac_id_o             (hm_id),
      .fsm_hmac_session_zeroize_o(hm_session_zeroize),
      .hmac_fsm_busy_i           (hm_busy),
      .hmac_fsm_mid_valid_i      (hm_mid_valid),
      .hmac_fsm_done_i           (hm_done),
      .hmac_fsm_mac_i            (hm_mac),
      .fsm_sk_load_o             (sk_load),
      .fsm_sk_clear_o            (sk_clear)
  );

  // ------------------------------------------------------------ helpers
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

  function automatic bit [255:0] model_mac(input bit [7:0] dom, input bit [127:0] f1,
                                           input bit [127:0] f2, input bit [63:0] idv,
                                           input bit [255:0] k);
    bit [255:0] m;
    auth_dpi_mac(int'(dom), f1, f2, idv, k, m);
    return m;
  endfunction

  // Section 4: most significant byte first.
  function automatic void put(ref bytes_t q, input bit [255:0] v, input int nbytes);
    for (int i = nbytes - 1; i >= 0; i--) q.push_back(v[8*i+:8]);
  endfunction

  function automatic bytes_t msg_m1(input bit [127:0] r_a);
    bytes_t q = '{8'h11};
    put(q, 256'(r_a), 16);
    return q;
  endfunction

  function automatic bytes_t msg_m2(input bit [63:0] idv, input bit [127:0] r_h,
                                    input bit [255:0] tag);
    bytes_t q = '{8'h12};
    put(q, 256'(idv), 8);
    put(q, 256'(r_h), 16);
    put(q, tag, 32);
    return q;
  endfunction

  function automatic bytes_t msg_m3(input bit [255:0] tag);
    bytes_t q = '{8'h13};
    put(q, tag, 32);
    return q;
  endfunction

  function automatic bytes_t msg_m4(input int code);
    bytes_t q = '{8'h14, 8'(code)};
    return q;
  endfunction

  function automatic bytes_t msg_p2(input bit [63:0] idv, input bit [255:0] k);
    bytes_t q = '{8'h22};
    put(q, 256'(idv), 8);
    put(q, k, 32);
    return q;
  endfunction

  function automatic bytes_t msg_fill(input byte unsigned t, input int len);
    bytes_t q;
    q.push_back(t);
    for (int i = 1; i < len; i++) q.push_back(8'($urandom));
    return q;
  endfunction

  function automatic string hex(input bytes_t q);
    string s = "";
    foreach (q[i]) s = {s, $sformatf("%02x", q[i])};
    return s;
  endfunction

  function automatic bit counts(input int code);
    case (code)
      CodeMac, CodeFormat, CodeLink, CodeTimeoutMsg, CodeTimeoutRng, CodeTimeoutKey,
          CodeProvDenied, CodeRefused:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ------------------------------------------------------------ bench knobs
  int unsigned       rng_gap_pct = 0;  // rng_valid low in this share of cycles
  bit                rng_on = 1'b1;
  int                rng_budget = -1;  // words the rng still gives (-1: no limit)
  int unsigned       tx_stall_pct = 0;  // lnk_tx_ready low in this share of cycles
  bit                tx_block = 1'b0;  // lnk_tx_ready held low
  int unsigned       done_min = 1;  // strobe delay after the last transfer
  int unsigned       done_max = 1;
  logic        [3:0] tx_status_next = 4'd0;  // status of the next strobe
  bit                tx_status_once = 1'b0;  // back to 0 after one strobe
  int unsigned       rx_gap_pct = 0;
  int unsigned       load_delay = LoadCycles;
  int unsigned       mac_min = MacCycles;
  int unsigned       mac_max = MacCycles;
  bit                lock_fire = 1'b0;  // the lockout unit starts a lockout at a counting END

  // The lockout unit's start output is combinational from the END cycle's
  // code (section 16.1).
  assign lock_start = status.end_valid && lock_fire && counts(int'(status.end_code));

  // ------------------------------------------------------------ key register
  logic [AU_KEY_W-1:0] arm_key;
  logic                arm_key_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kreg_present <= 1'b0;
      kreg_key     <= '0;
    end else if (key_zeroize) begin
      kreg_present <= 1'b0;
      kreg_key     <= '0;
    end else if (key_take) begin
      kreg_present <= 1'b1;
      kreg_key     <= key_port;
    end else if (arm_key_wr) begin
      kreg_present <= 1'b1;
      kreg_key     <= arm_key;
    end
  end

  // ------------------------------------------------------------ HMAC engine
  // Contract of section 16.1: a key load or a MAC start only on an idle
  // engine, a MAC start only with valid midstates; the key zeroize stops any
  // block and clears the midstates, the session zeroize stops a MAC.
  mac_req_t                   reqs                                  [$];
  int unsigned                key_loads = 0;
  bit          [AU_KEY_W-1:0] hm_key;
  int                         hm_kind = 0;  // 0 idle, 1 load, 2 MAC
  int unsigned                hm_end = 0;
  bit          [AU_KEY_W-1:0] hm_result;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hm_kind = 0;
      hm_busy <= 1'b0;
      hm_mid_valid <= 1'b0;
      hm_done <= 1'b0;
      hm_mac <= '0;
    end else begin
      bit mid_n, done_n;
      mid_n  = hm_mid_valid;
      done_n = 1'b0;
      if (key_zeroize) begin
        hm_kind = 0;
        mid_n   = 1'b0;
      end else if (hm_session_zeroize && hm_kind == 2) begin
        hm_kind = 0;
      end
      if (hm_kind == 1 && cycle + 1 == hm_end) begin
        hm_kind = 0;
        mid_n   = 1'b1;
      end
      if (hm_kind == 2 && cycle + 1 == hm_end) begin
        hm_kind = 0;
        done_n  = 1'b1;
        hm_mac <= hm_result;
      end
      if (hm_key_load) begin
        if (hm_busy) fail("key load strobe on a busy HMAC engine");
        if (hm_mac_start) fail("key load and MAC start in one cycle");
        hm_key = kreg_key;
        key_loads++;
        mid_n   = 1'b0;
        hm_kind = 1;
        hm_end  = cycle + load_delay;
      end
      if (hm_mac_start) begin
        mac_req_t r;
        if (hm_busy) fail("MAC start on a busy HMAC engine");
        if (!hm_mid_valid) fail("MAC start without valid midstates");
        r.domain = hm_domain;
        r.first = hm_first;
        r.second = hm_second;
        r.id = hm_id;
        r.cycle = cycle;
        reqs.push_back(r);
        hm_result = model_mac(hm_domain, hm_first, hm_second, hm_id, hm_key);
        hm_kind = 2;
        hm_end = cycle + $urandom_range(mac_max, mac_min);
        hm_mac <= rand256();
      end
      if (key_zeroize) hm_mac <= '0;
      hm_mid_valid <= mid_n;
      hm_done <= done_n;
      hm_busy <= (hm_kind != 0) || done_n;
    end
  end

  // ------------------------------------------------------------ rng stream
  bit [31:0] rng_words[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_valid <= 1'b0;
      rng_data  <= '0;
    end else begin
      bit v;
      if (rng_valid && rng_ready) begin
        rng_words.push_back(rng_data);
        if (rng_budget > 0) rng_budget--;
      end
      v = rng_on && (rng_budget != 0) && ($urandom_range(99) >= rng_gap_pct);
      if (!(rng_valid && !rng_ready)) rng_data <= $urandom;
      rng_valid <= v;
    end
  end

  // ------------------------------------------------------------ TX sink
  // Plays puf_link's client TX side: ready low from a last transfer to its
  // strobe, random stalls; checks section 7.6 on every cycle and compares
  // each message with exp_next (a cut one with its prefix, section 7.6).
  bytes_t            tx_cur;
  bytes_t            tx_msgs                                           [$];
  int unsigned       tx_offer_cycle                                    [$];
  int unsigned       tx_last_cycle                                     [$];
  bytes_t            exp_next;
  bit                exp_set = 1'b0;
  bytes_t            exp_after;  // the message expected after exp_next
  bit                exp_after_set = 1'b0;
  int unsigned       tx_count = 0;
  int unsigned       tx_cuts = 0;
  int unsigned       tx_withdrawn = 0;
  int unsigned       cut_prefix                                        [$];
  bit                tx_owed = 1'b0;
  int unsigned       tx_done_at = 0;
  logic        [3:0] tx_owed_status;
  bit                tx_offering = 1'b0;
  int unsigned       tx_offer_start = 0;
  logic              tx_prev_wait = 1'b0;
  logic        [7:0] tx_prev_data;
  logic              tx_prev_last;

  task automatic check_msg(input bytes_t got);
    if (!exp_set) begin
      fail($sformatf("unexpected TX message %s", hex(got)));
      return;
    end
    if (got.size() == CutBytes && exp_next.size() != CutBytes) begin
      int unsigned p;
      tx_cuts++;
      if (cut_prefix.size() == 0) begin
        fail("a 256-byte message without a cut in TX");
        p = 0;
      end else p = cut_prefix.pop_front();
      for (int i = 0; i < CutBytes; i++) begin
        byte unsigned want = (i < p) ? exp_next[i] : 8'h00;
        if (got[i] !== want) begin
          fail($sformatf(
               "cut message byte %0d %02x, %02x expected (prefix %0d of %s)",
               i,
               got[i],
               want,
               p,
               hex(
                   exp_next
               )
               ));
          break;
        end
      end
    end else if (got != exp_next) begin
      fail($sformatf("TX message %s, expected %s", hex(got), hex(exp_next)));
    end
    exp_set = 1'b0;
    if (exp_after_set) begin
      exp_next = exp_after;
      exp_set = 1'b1;
      exp_after_set = 1'b0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ready  <= 1'b0;
      tx_done   <= 1'b0;
      tx_status <= '0;
      tx_cur.delete();
      tx_owed = 1'b0;
      tx_offering = 1'b0;
      tx_prev_wait = 1'b0;
    end else begin
      bit done_n;
      done_n = 1'b0;
      if (tx_prev_wait && tx_cur.size() != 0) begin
        // Hold rule: an offered byte of an open message stays until taken.
        if (!tx_valid || tx_data !== tx_prev_data || tx_last !== tx_prev_last)
          fail($sformatf(
               "offered byte changed before it was taken: %b %02x %b -> %b %02x %b",
               1'b1,
               tx_prev_data,
               tx_prev_last,
               tx_valid,
               tx_data,
               tx_last
               ));
      end
      if (tx_cur.size() != 0 && !tx_valid) fail("open message not offered in every cycle");
      if (tx_owed && tx_valid) fail("byte offered while the previous message's strobe is owed");
      if (tx_valid && !tx_offering && tx_cur.size() == 0) begin
        tx_offering = 1'b1;
        tx_offer_start = cycle;
      end
      if (!tx_valid && tx_offering && tx_cur.size() == 0) begin
        tx_offering = 1'b0;
        tx_withdrawn++;
      end
      if (tx_valid && tx_ready) begin
        tx_cur.push_back(tx_data);
        if (tx_last) begin
          tx_msgs.push_back(tx_cur);
          tx_offer_cycle.push_back(tx_offer_start);
          tx_last_cycle.push_back(cycle);
          check_msg(tx_cur);
          tx_count++;
          tx_cur.delete();
          tx_offering = 1'b0;
          tx_owed = 1'b1;
          tx_done_at = cycle + $urandom_range(done_max, done_min);
          tx_owed_status = tx_status_next;
          if (tx_status_once) begin
            tx_status_next = 4'd0;
            tx_status_once = 1'b0;
          end
        end else if (tx_cur.size() >= CutBytes) begin
          fail("TX message longer than 256 bytes");
          tx_cur.delete();
        end
      end
      if (tx_owed && cycle + 1 == tx_done_at) begin
        done_n = 1'b1;
        tx_status <= tx_owed_status;
      end else begin
        tx_status <= 4'($urandom);
      end
      if (tx_owed && cycle == tx_done_at) tx_owed = 1'b0;
      tx_prev_wait = tx_valid && !tx_ready;
      tx_prev_data = tx_data;
      tx_prev_last = tx_last;
      tx_done  <= done_n;
      tx_ready <= !tx_owed && !done_n && !tx_block && ($urandom_range(99) >= tx_stall_pct);
    end
  end

  // Strobe now for a message whose strobe was held back (a long done delay).
  task automatic release_strobe();
    if (tx_owed) tx_done_at = cycle + 2;
  endtask

  // ------------------------------------------------------------ cut monitor
  // Section 7.6: a state change TX -> END with the message open after the
  // transfer of that cycle is a cut; the prefix is the bytes taken plus the
  // byte held in the cut cycle. With nothing taken, the offer is withdrawn.
  auth_state_e mon_state_prev = AU_ST_IDLE;
  int unsigned mon_taken = 0;  // bytes of the current message taken so far
  logic mon_v_prev, mon_r_prev;
  int unsigned mon_taken_prev = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      if (mon_state_prev == AU_ST_TX && status.state == AU_ST_END) begin
        int unsigned p;
        p = mon_taken_prev + ((mon_v_prev && !mon_r_prev) ? 1 : 0);
        if (mon_taken_prev == 0) begin
          if (tx_valid) fail("withdrawn offer still valid in END");
        end else if (exp_set && p < exp_next.size()) begin
          cut_prefix.push_back(p);
        end
      end
      mon_state_prev = status.state;
      mon_v_prev = tx_valid;
      mon_r_prev = tx_ready;
      mon_taken_prev = tx_cur.size();
      if (tx_valid && tx_ready) mon_taken_prev++;
      if (tx_valid && tx_ready && tx_last) mon_taken_prev = 0;
    end else begin
      mon_state_prev = AU_ST_IDLE;
    end
  end

  // ------------------------------------------------------------ END monitor
  end_t                       ends                                                 [$];
  int unsigned                sk_loads = 0;
  int unsigned                sk_clears = 0;
  int unsigned                key_acks = 0;
  int unsigned                last_sk_load_cycle = 0;
  bit          [AU_KEY_W-1:0] sk_value;  // the MAC output at the SK load edge
  bit          [AU_KEY_W-1:0] prov_value;  // fsm_csr_prov_key_o at the PROV_K load
  int unsigned                prov_loads = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (status.end_valid) begin
        end_t e;
        e.code = int'(status.end_code);
        e.prov = status.end_prov;
        e.cycle = cycle;
        e.key_zeroize = key_zeroize;
        e.sk_clear = sk_clear;
        e.lock_start = lock_start;
        ends.push_back(e);
        if (status.state != AU_ST_END) fail("end_valid outside END");
        if (lock_start && !(key_zeroize && sk_clear))
          fail("lockout start without K and session key zeroize in its END cycle");
      end
      if (sk_load) begin
        sk_loads++;
        last_sk_load_cycle = cycle;
        sk_value = hm_mac;
        if (reqs.size() == 0 || reqs[$].domain != AU_D3) fail("SK load not after a MAC SK");
      end
      if (sk_clear) sk_clears++;
      if (status.prov_load) begin
        prov_loads++;
        prov_value = csr_prov_key;
        if (!IsArm) fail("PROV_K load at the HEAD");
        if (status.state != AU_ST_DECIDE) fail("PROV_K load outside DECIDE");
      end
      if (key_ack) key_acks++;
      if (IsArm && (key_ack || key_take)) fail("ARM raised key_ack_o or key take");
      if ((alarm || selftest_fail) && !(key_zeroize && sk_clear))
        fail("alarm or self-test failure without K and session key zeroize in that cycle");
      if (cfg.clear && !(key_zeroize && sk_clear))
        fail("CLEAR action without K and session key zeroize in that cycle");
    end
  end

  // ------------------------------------------------------------ drivers
  bit [255:0] bench_key;
  bit [ 63:0] bench_id;

  task automatic idle_inputs();
    cfg = '0;
    cfg.en = 1'b1;
    cfg.msg_timeout = 32'd3000;
    cfg.rng_timeout = 32'd300;
    cfg.key_timeout = 32'd3000;
    lock_locked = 1'b0;
    rx_valid = 1'b0;
    rx_data = '0;
    rx_last = 1'b0;
    key_valid = 1'b0;
    key_port = '0;
    alarm = 1'b0;
    selftest_fail = 1'b0;
    provision_en = 1'b0;
    arm_key_wr = 1'b0;
    arm_key = '0;
  endtask

  task automatic defaults();
    rng_gap_pct = 0;
    rng_on = 1'b1;
    rng_budget = -1;
    tx_stall_pct = 0;
    tx_block = 1'b0;
    done_min = 1;
    done_max = 1;
    tx_status_next = 4'd0;
    tx_status_once = 1'b0;
    rx_gap_pct = 0;
    load_delay = LoadCycles;
    mac_min = MacCycles;
    mac_max = MacCycles;
    lock_fire = 1'b0;
  endtask

  task automatic stalls();
    rng_gap_pct = 40;
    tx_stall_pct = 40;
    done_min = 1;
    done_max = 40;
    rx_gap_pct = 40;
    load_delay = LoadCycles + $urandom_range(0, 60);
    mac_min = MacCycles;
    mac_max = MacCycles + 60;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (status.state !== AU_ST_IDLE) fail("not IDLE after reset");
    if (tx_valid !== 1'b0 || rx_ready === 1'bx || rng_ready !== 1'b0)
      fail("TX valid or rng ready after reset");
    if (key_ack !== 1'b0 || sk_load !== 1'b0 || hm_mac_start !== 1'b0 || hm_key_load !== 1'b0)
      fail("strobe high after reset");
    ends.delete();
    sk_loads = 0;
    reqs.delete();
    rng_words.delete();
    tx_msgs.delete();
    tx_offer_cycle.delete();
    tx_last_cycle.delete();
    cut_prefix.delete();
    exp_set = 1'b0;
    bench_id = {$urandom, $urandom};
    id_h = bench_id;
  endtask

  task automatic expect_msg(input bytes_t m);
    exp_next = m;
    exp_set  = 1'b1;
  endtask

  // Holds the offered byte until the sequencer takes it; after max_wait
  // cycles without ready the offer is withdrawn and taken is 0.
  task automatic rx_hold_until_taken(input int unsigned max_wait, output bit taken);
    int unsigned waited = 0;
    taken = 1'b0;
    forever begin
      @(posedge clk);
      if (rx_ready) break;
      if (++waited > max_wait) begin
        @(negedge clk);
        rx_valid = 1'b0;
        rx_last  = 1'b0;
        return;
      end
    end
    taken = 1'b1;
  endtask

  // One message on the RX stream with random gaps; returns whether all of
  // it was taken within max_wait cycles per byte.
  int unsigned rx_last_cycle = 0;
  task automatic rx_send(input bytes_t m, output bit taken, input int unsigned max_wait = 20000);
    bit byte_taken;
    taken = 1'b0;
    foreach (m[i]) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) < rx_gap_pct) begin
        rx_valid = 1'b0;
        rx_data  = 8'($urandom);
        @(negedge clk);
      end
      rx_valid = 1'b1;
      rx_data  = m[i];
      rx_last  = (i == m.size() - 1);
      rx_hold_until_taken(max_wait, byte_taken);
      if (!byte_taken) return;
      if (rx_last) rx_last_cycle = cycle;
    end
    @(negedge clk);
    rx_valid = 1'b0;
    rx_last = 1'b0;
    taken = 1'b1;
  endtask

  task automatic rx_put(input bytes_t m);
    bit taken;
    rx_send(m, taken);
    if (!taken) fail($sformatf("RX message %s not taken", hex(m)));
  endtask

  // Waits for END; fails after max cycles.
  task automatic wait_end(output end_t e, input int unsigned max = 20000);
    int unsigned n = 0;
    while (ends.size() == 0) begin
      @(negedge clk);
      if (++n > max) begin
        fail("no END");
        e.code = -1;
        return;
      end
    end
    e = ends.pop_front();
  endtask

  task automatic expect_end(input int code, input string what, input bit prov = 1'b0);
    end_t e;
    wait_end(e);
    if (e.code != code) fail($sformatf("%s: END code %0d, %0d expected", what, e.code, code));
    if (e.code == code && code == CodeOk && e.prov != prov)
      fail($sformatf("%s: end_prov %b", what, e.prov));
    repeat (3) @(negedge clk);
    if (exp_set) fail($sformatf("%s: expected message %s not sent", what, hex(exp_next)));
    exp_set = 1'b0;
  endtask

  task automatic wait_state(input auth_state_e st, input int unsigned max = 20000);
    int unsigned n = 0;
    while (status.state != st) begin
      @(negedge clk);
      if (++n > max) begin
        fail($sformatf("state %s not reached", st.name()));
        return;
      end
    end
  endtask

  task automatic wait_rng4(output bit [127:0] r, input int unsigned base = 0);
    int unsigned n = 0;
    while (rng_words.size() < base + 4) begin
      @(negedge clk);
      if (++n > 20000) begin
        fail("no four rng words");
        return;
      end
    end
    r = {rng_words[base], rng_words[base+1], rng_words[base+2], rng_words[base+3]};
  endtask

  task automatic wait_tx(input int unsigned n_before, input int unsigned max = 20000);
    int unsigned n = 0;
    while (tx_count == n_before) begin
      @(negedge clk);
      if (++n > max) begin
        fail("TX message not completed");
        return;
      end
    end
  endtask

  task automatic check_req(input int idx, input bit [7:0] dom, input bit [127:0] f1,
                           input bit [127:0] f2, input bit [63:0] idv, input string what);
    if (idx >= reqs.size()) begin
      fail($sformatf("%s: MAC request %0d missing", what, idx));
      return;
    end
    if (reqs[idx].domain != dom || reqs[idx].first != f1 || reqs[idx].second != f2 ||
        reqs[idx].id != idv)
      fail($sformatf(
           "%s: MAC request %0d domain %02x fields %h %h %h",
           what,
           idx,
           reqs[idx].domain,
           reqs[idx].first,
           reqs[idx].second,
           reqs[idx].id
           ));
  endtask

  // HEAD: K from the key port (section 8), then the midstates.
  task automatic head_key(input bit [255:0] k, input bit wait_mid = 1'b1);
    int unsigned n = 0;
    int unsigned loads0 = key_loads;
    @(negedge clk);
    key_port  = k;
    key_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (key_ack) break;
      if (++n > 2000) begin
        fail("key not taken");
        break;
      end
    end
    @(negedge clk);
    key_valid = 1'b0;
    key_port  = rand256();
    bench_key = k;
    if (key_ack) fail("key_ack_o longer than one cycle");
    n = 0;
    while (key_loads == loads0 && n < 20) begin
      @(negedge clk);
      n++;
    end
    if (key_loads == loads0) fail("no key load after a key take");
    else if (hm_key != k) fail("key load on another K than the one taken");
    if (wait_mid) while (!hm_mid_valid) @(negedge clk);
  endtask

  // ------------------------------------------------------------ HEAD session
  bit [127:0] s_ra, s_rh;
  bit [255:0] s_th, s_ta;
  int unsigned lat_m1m2, lat_m3m4;

  // kind: 0 good, 1 T_A wrong in byte 0, 2 wrong in byte 31, 3 malformed M3.
  task automatic head_session(input int kind, input bytes_t bad = '{}, input int m4_code = 0);
    bytes_t m3;
    int unsigned n0;
    s_ra = rand128();
    rng_words.delete();
    reqs.delete();
    n0 = tx_count;
    rx_put(msg_m1(s_ra));
    wait_rng4(s_rh);
    s_th = model_mac(AU_D1, s_ra, s_rh, bench_id, bench_key);
    expect_msg(msg_m2(bench_id, s_rh, s_th));
    wait_tx(n0);
    lat_m1m2 = tx_offer_cycle[$] - rx_last_cycle;
    check_req(0, AU_D1, s_ra, s_rh, bench_id, "T_H");
    s_ta = model_mac(AU_D2, s_rh, s_ra, bench_id, bench_key);
    m3   = msg_m3(s_ta);
    if (kind == 1) m3[1] ^= 8'h01 << $urandom_range(7);
    if (kind == 2) m3[32] ^= 8'h01 << $urandom_range(7);
    if (kind == 3) m3 = bad;
    expect_msg(msg_m4(m4_code));
    n0 = tx_count;
    rx_put(m3);
    wait_tx(n0);
    lat_m3m4 = tx_offer_cycle[$] - rx_last_cycle;
    if (kind != 3) check_req(1, AU_D2, s_rh, s_ra, bench_id, "T_A'");
  endtask

  task automatic head_good_one(input string what);
    end_t e;
    int unsigned sk0 = sk_loads;
    int unsigned clr0 = sk_clears;
    head_session(0);
    wait_end(e);
    if (e.code != CodeOk) fail($sformatf("%s: END code %0d", what, e.code));
    check_req(2, AU_D3, s_ra, s_rh, bench_id, "SK");
    if (sk_loads != sk0 + 1) fail($sformatf("%s: %0d SK loads", what, sk_loads - sk0));
    else if (sk_value != model_mac(AU_D3, s_ra, s_rh, bench_id, bench_key))
      fail("SK load with another value than the MAC SK");
    if (sk_clears == clr0) fail("no session key port clear at DECIDE row 7");
    if (e.key_zeroize) fail("HEAD zeroized K at a good END");
    if (reqs.size() != 3) fail($sformatf("%s: %0d MAC requests", what, reqs.size()));
  endtask

  task automatic head_setup();
    do_reset();
    head_key(rand256());
  endtask

  task automatic head_good(input int count, input bit with_stalls);
    head_setup();
    for (int i = 0; i < count; i++) begin
      if (with_stalls) stalls();
      head_good_one($sformatf("session %0d", i));
    end
  endtask

  // Section 13 table with the rng offering every cycle and valid midstates.
  task automatic head_timing();
    head_setup();
    for (int i = 0; i < 4; i++) begin
      head_good_one("timing");
      $display("MEASURE auth_fsm_head_m1_m2_cycles %0d (specification %0d, budget %0d)", lat_m1m2,
               TableM1M2, BudgetM1M2);
      $display("MEASURE auth_fsm_head_m3_m4_cycles %0d (specification %0d, budget %0d)", lat_m3m4,
               TableM3M4, BudgetM3M4);
      if (lat_m1m2 > BudgetM1M2) fail($sformatf("M1 to M2 %0d cycles over budget", lat_m1m2));
      if (lat_m3m4 > BudgetM3M4) fail($sformatf("M3 to M4 %0d cycles over budget", lat_m3m4));
      if (lat_m1m2 != TableM1M2)
        fail($sformatf("M1 to M2 %0d cycles, section 13 %0d", lat_m1m2, TableM1M2));
      if (lat_m3m4 != TableM3M4)
        fail($sformatf("M3 to M4 %0d cycles, section 13 %0d", lat_m3m4, TableM3M4));
    end
    // A key load still running when M1 arrives adds at most 137 (281 in all).
    @(negedge clk);
    key_port  = rand256();
    key_valid = 1'b1;
    while (!key_ack) @(negedge clk);
    bench_key = key_port;
    key_valid = 1'b0;
    head_good_one("M1 during a key load");
    $display("MEASURE auth_fsm_head_m1_m2_key_load_cycles %0d (specification at most 281)",
             lat_m1m2);
    if (lat_m1m2 > 281) fail($sformatf("M1 to M2 during a key load %0d cycles", lat_m1m2));
  endtask

  // Constant-time compare: T_A wrong in its first or last byte, and good.
  task automatic head_ct(input int count);
    int unsigned lat_first = 0, lat_last = 0, lat_good = 0;
    head_setup();
    for (int i = 0; i < count; i++) begin
      head_session(1, '{}, CodeMac);
      expect_end(CodeMac, "T_A wrong in byte 0");
      if (i == 0) lat_first = lat_m3m4;
      else if (lat_m3m4 != lat_first) fail("byte-0 mismatch timing varies");
      head_session(2, '{}, CodeMac);
      expect_end(CodeMac, "T_A wrong in byte 31");
      if (i == 0) lat_last = lat_m3m4;
      else if (lat_m3m4 != lat_last) fail("byte-31 mismatch timing varies");
      head_good_one("good between wrong tags");
      if (i == 0) lat_good = lat_m3m4;
    end
    $display("MEASURE auth_fsm_head_cmp_cycles first %0d last %0d match %0d", lat_first, lat_last,
             lat_good);
    if (lat_first != lat_last || lat_first != lat_good)
      fail($sformatf(
           "decision timing differs: byte 0 %0d, byte 31 %0d, match %0d",
           lat_first,
           lat_last,
           lat_good
           ));
    if (sk_loads != count) fail("session key loaded after a wrong tag");
  endtask

  // A request in IDLE and its single answer.
  task automatic head_request(input bytes_t req, input int code, input string what);
    expect_msg(msg_m4(code));
    rx_put(req);
    expect_end(code, what);
  endtask

  // Section 7.2 rows 1 to 8.
  task automatic head_rows();
    bytes_t bad;
    bit taken;
    head_setup();
    // Row 1, 2: alarm and self-test on both request types.
    for (int t = 0; t < 2; t++) begin
      bytes_t req = (t == 0) ? msg_m1(rand128()) : '{8'h21};
      provision_en = 1'($urandom);
      @(negedge clk);
      alarm = 1'b1;
      head_request(req, CodeAlarm, "row 1");
      alarm = 1'b0;
      head_key(rand256());
      @(negedge clk);
      selftest_fail = 1'b1;
      alarm = 1'($urandom);  // row 1 comes first when both are high
      head_request(req, alarm ? CodeAlarm : CodeSelftest, "row 2");
      selftest_fail = 1'b0;
      alarm = 1'b0;
      head_key(rand256());
      // Row 3: lockout running.
      lock_locked = 1'b1;
      head_request(req, CodeLocked, "row 3");
      lock_locked = 1'b0;
    end
    // Row 4: P1 with provision_en_i low (counts).
    provision_en = 1'b0;
    head_request('{8'h21}, CodeProvDenied, "row 4");
    // Row 6: P1 with provision_en_i high: P2, end 0 (prov), or LINK.
    provision_en = 1'b1;
    expect_msg(msg_p2(bench_id, bench_key));
    rx_put('{8'h21});
    expect_end(CodeOk, "row 6", 1'b1);
    tx_status_next = 4'd5;
    tx_status_once = 1'b1;
    expect_msg(msg_p2(bench_id, bench_key));
    rx_put('{8'h21});
    expect_end(CodeLink, "row 6 link", 1'b1);
    if (status.link_code != 4'd5) fail($sformatf("LINK_CODE %0d after P2", status.link_code));
    provision_en = 1'b0;
    // Row 8: type, length, truncation and the saturating length count.
    head_request(msg_fill(8'h11, 16), CodeFormat, "row 8 M1 of 16");
    head_request(msg_fill(8'h11, 18), CodeFormat, "row 8 M1 of 18");
    head_request(msg_fill(8'h11, 5), CodeFormat, "row 8 M1 truncated");
    head_request(msg_fill(8'h11, 17 + 128), CodeFormat, "row 8 M1 of 145");
    head_request(msg_fill(8'h21, 1 + 128), CodeFormat, "row 8 P1 of 129");
    head_request(msg_fill(8'h11, 250), CodeFormat, "row 8 M1 of 250");
    head_request(msg_fill(8'h21, 2), CodeFormat, "row 8 P1 of 2");
    head_request(msg_fill(8'h13, 33), CodeFormat, "row 8 M3 in IDLE");
    head_request(msg_fill(8'h14, 2), CodeFormat, "row 8 RESULT in IDLE");
    do begin
      bad = msg_fill(8'($urandom), 17);
    end while (bad[0] == 8'h11 || bad[0] == 8'h21);
    head_request(bad, CodeFormat, "row 8 other type");
    head_request(msg_fill(8'h11, 1), CodeFormat, "row 8 type byte only");
    // Malformed with alarm: not a request, so row 8.
    @(negedge clk);
    alarm = 1'b1;
    head_request(msg_fill(8'h11, 16), CodeFormat, "row 8 with alarm");
    alarm = 1'b0;
    // Row 5: no K since the zeroization of the alarm above.
    head_request(msg_m1(rand128()), CodeNokey, "row 5 M1");
    provision_en = 1'b1;
    head_request('{8'h21}, CodeNokey, "row 5 P1");
    provision_en = 1'b0;
    // Row 7 after a new key; CONFIG.EN low takes nothing.
    head_key(rand256());
    head_good_one("row 7");
    cfg.en = 1'b0;
    rx_send(msg_m1(rand128()), taken, 200);
    repeat (20) @(negedge clk);
    if (ends.size() != 0 || status.state != AU_ST_IDLE) fail("HEAD acted with CONFIG.EN low");
    cfg.en = 1'b1;
    head_good_one("row 7 after EN");
  endtask

  // In-session malformed M3 and wrong tag.
  task automatic head_m3_bad();
    bytes_t bads[$];
    head_setup();
    bads.push_back(msg_fill(8'h11, 33));
    bads.push_back(msg_fill(8'h13, 32));
    bads.push_back(msg_fill(8'h13, 34));
    bads.push_back(msg_fill(8'h13, 4));
    bads.push_back(msg_fill(8'h13, 33 + 128));
    bads.push_back(msg_fill(8'h14, 2));
    foreach (bads[i]) begin
      head_session(3, bads[i], CodeFormat);
      expect_end(CodeFormat, $sformatf("malformed M3 %0d", i));
    end
    head_session(1, '{}, CodeMac);
    expect_end(CodeMac, "wrong T_A");
    if (sk_loads != 0) fail("SK loaded after a failed session");
    head_good_one("after bad M3");
  endtask

  // Timeouts: RNG, TX (nothing taken), TX_WAIT, RX; a wait lasts at most
  // its timeout plus one cycle (section 7.1).
  task automatic check_dur(input int unsigned from, input int unsigned to, input int unsigned tmo,
                           input string what);
    int unsigned d = to - from;
    if (d > tmo + 3 || d + 3 < tmo)
      fail($sformatf("%s: ended after %0d cycles, timeout %0d", what, d, tmo));
  endtask

  task automatic head_timeouts();
    end_t e;
    int unsigned t0;
    head_setup();
    // RNG.
    rng_on = 1'b0;
    rx_put(msg_m1(rand128()));
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutRng) fail($sformatf("rng timeout: code %0d", e.code));
    check_dur(t0, e.cycle, cfg.rng_timeout, "RNG_TIMEOUT");
    rng_on = 1'b1;
    // RNG timeout with a rng that gives three words.
    rng_words.delete();
    rng_budget = 3;
    rx_put(msg_m1(rand128()));
    expect_end(CodeTimeoutRng, "rng timeout after three words");
    if (rng_words.size() != 3) fail("rng words");
    rng_budget = -1;
    // TX with the link taking nothing: the offer is withdrawn.
    tx_block = 1'b1;
    s_ra = rand128();
    rng_words.delete();
    rx_put(msg_m1(s_ra));
    wait_state(AU_ST_TX);
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("TX timeout: code %0d", e.code));
    check_dur(t0, e.cycle, cfg.msg_timeout, "MSG_TIMEOUT in TX");
    tx_block = 1'b0;
    repeat (5) @(negedge clk);
    if (tx_valid) fail("TX valid after a withdrawn offer");
    // TX_WAIT: no strobe.
    done_min = 100000;
    done_max = 100000;
    s_ra = rand128();
    rng_words.delete();
    rx_put(msg_m1(s_ra));
    wait_rng4(s_rh);
    expect_msg(msg_m2(bench_id, s_rh, model_mac(AU_D1, s_ra, s_rh, bench_id, bench_key)));
    wait_state(AU_ST_TX_WAIT);
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("TX_WAIT timeout: code %0d", e.code));
    check_dur(t0, e.cycle, cfg.msg_timeout, "MSG_TIMEOUT in TX_WAIT");
    // The next exchange's message waits for the owed strobe (section 7.6):
    // a malformed request's RESULT stays unoffered until the strobe.
    done_min = 1;
    done_max = 1;
    expect_msg(msg_m4(CodeFormat));
    rx_put(msg_fill(8'h11, 3));
    repeat (200) @(negedge clk);
    if (!exp_set) fail("RESULT sent before the owed strobe");
    release_strobe();
    expect_end(CodeFormat, "refusal after the owed strobe");
    // RX: no M3.
    s_ra = rand128();
    rng_words.delete();
    rx_put(msg_m1(s_ra));
    wait_rng4(s_rh);
    expect_msg(msg_m2(bench_id, s_rh, model_mac(AU_D1, s_ra, s_rh, bench_id, bench_key)));
    wait_state(AU_ST_RX);
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("RX timeout: code %0d", e.code));
    check_dur(t0, e.cycle, cfg.msg_timeout, "MSG_TIMEOUT in RX");
    // A refusal stuck in TX ends with the timeout (section 7.2).
    tx_block = 1'b1;
    rx_put(msg_fill(8'h11, 3));
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("refusal TX timeout: code %0d", e.code));
    tx_block = 1'b0;
    head_good_one("after timeouts");
  endtask

  // Link status not 0: M2 and M4 end LINK; a refusal keeps its code.
  task automatic head_link();
    end_t e;
    head_setup();
    s_ra = rand128();
    rng_words.delete();
    tx_status_next = 4'd2;
    tx_status_once = 1'b1;
    rx_put(msg_m1(s_ra));
    wait_rng4(s_rh);
    expect_msg(msg_m2(bench_id, s_rh, model_mac(AU_D1, s_ra, s_rh, bench_id, bench_key)));
    expect_end(CodeLink, "M2 link status");
    if (status.link_code != 4'd2) fail($sformatf("LINK_CODE %0d", status.link_code));
    // M4: status not 0, no session key.
    s_ra = rand128();
    rng_words.delete();
    reqs.delete();
    rx_put(msg_m1(s_ra));
    wait_rng4(s_rh);
    expect_msg(msg_m2(bench_id, s_rh, model_mac(AU_D1, s_ra, s_rh, bench_id, bench_key)));
    wait_state(AU_ST_RX);
    repeat (3) @(negedge clk);
    expect_msg(msg_m4(0));
    tx_status_next = 4'd9;
    tx_status_once = 1'b1;
    rx_put(msg_m3(model_mac(AU_D2, s_rh, s_ra, bench_id, bench_key)));
    expect_end(CodeLink, "M4 link status");
    if (status.link_code != 4'd9) fail($sformatf("LINK_CODE %0d", status.link_code));
    if (sk_loads != 0) fail("session key after a failed RESULT(0)");
    // A refusal's link failure is only counted by the link.
    tx_status_next = 4'd4;
    tx_status_once = 1'b1;
    head_request(msg_fill(8'h33, 4), CodeFormat, "refusal with link status");
    head_good_one("after link failures");
  endtask

  // ------------------------------------------------------------ ARM session
  bit [63:0] a_id;
  int unsigned a_kd_cycle;

  // m2_kind: 0 good, 1 T_H wrong byte 0, 2 wrong byte 31, 3 'bad' instead.
  // m4: the RESULT to answer M3 with.
  task automatic arm_start();
    @(negedge clk);
    cfg.start = 1'b1;
    @(negedge clk);
    cfg.start = 1'b0;
  endtask

  task automatic arm_key_write(input bit [255:0] k);
    @(negedge clk);
    arm_key = k;
    arm_key_wr = 1'b1;
    @(negedge clk);
    arm_key_wr = 1'b0;
  endtask

  task automatic arm_key_done();
    @(negedge clk);
    cfg.key_done = 1'b1;
    a_kd_cycle   = cycle;
    @(negedge clk);
    cfg.key_done = 1'b0;
  endtask

  task automatic arm_session(input int m2_kind, input bytes_t bad = '{},
                             input bytes_t m4 = '{8'h14, 8'h00});
    arm_send_m1();
    arm_answer(m2_kind, bad, m4);
  endtask

  // A session's first half: the head's R_H, ID_H and K drawn, START, M1
  // checked.
  task automatic arm_send_m1();
    int unsigned n0 = tx_count;
    s_rh = rand128();
    a_id = {$urandom, $urandom};
    bench_key = rand256();
    rng_words.delete();
    reqs.delete();
    arm_start();
    wait_rng4(s_ra);
    expect_msg(msg_m1(s_ra));
    wait_tx(n0);
  endtask

  // Its second half: M2 (or 'bad') once the ARM is in RX, the key, M3, M4.
  task automatic arm_answer(input int m2_kind, input bytes_t bad = '{},
                            input bytes_t m4 = '{8'h14, 8'h00});
    bytes_t m2;
    int unsigned n0;
    s_th = model_mac(AU_D1, s_ra, s_rh, a_id, bench_key);
    m2   = msg_m2(a_id, s_rh, s_th);
    if (m2_kind == 1) m2[25] ^= 8'h80 >> $urandom_range(7);
    if (m2_kind == 2) m2[56] ^= 8'h80 >> $urandom_range(7);
    if (m2_kind == 3) m2 = bad;
    wait_state(AU_ST_RX);
    rx_put(m2);
    if (m2_kind == 3) return;
    wait_state(AU_ST_KEY_WAIT);
    if (csr_id_h != a_id) fail($sformatf("ID_H %h, %h received", csr_id_h, a_id));
    repeat ($urandom_range(0, 20)) @(negedge clk);
    arm_key_write(bench_key);
    arm_key_done();
    if (m2_kind != 0) return;
    s_ta = model_mac(AU_D2, s_rh, s_ra, a_id, bench_key);
    n0   = tx_count;
    expect_msg(msg_m3(s_ta));
    wait_tx(n0);
    check_req(0, AU_D1, s_ra, s_rh, a_id, "T_H'");
    check_req(1, AU_D2, s_rh, s_ra, a_id, "T_A");
    wait_state(AU_ST_RX);
    repeat ($urandom_range(0, 30)) @(negedge clk);
    rx_put(m4);
  endtask

  task automatic arm_good_one(input string what);
    end_t e;
    int unsigned sk0 = sk_loads;
    int unsigned clr0 = sk_clears;
    arm_session(0);
    wait_end(e);
    if (e.code != CodeOk) fail($sformatf("%s: END code %0d", what, e.code));
    check_req(2, AU_D3, s_ra, s_rh, a_id, "SK");
    if (reqs.size() != 3) fail($sformatf("%s: %0d MAC requests", what, reqs.size()));
    if (sk_loads != sk0 + 1) fail($sformatf("%s: %0d SK loads", what, sk_loads - sk0));
    else if (sk_value != model_mac(AU_D3, s_ra, s_rh, a_id, bench_key))
      fail("SK load with another value than the MAC SK");
    if (sk_clears == clr0) fail("no session key port clear at START");
    if (!e.key_zeroize) fail("ARM did not zeroize K at END");
  endtask

  task automatic arm_good(input int count, input bit with_stalls);
    do_reset();
    for (int i = 0; i < count; i++) begin
      if (with_stalls) stalls();
      arm_good_one($sformatf("session %0d", i));
    end
  endtask

  // Section 7.3 steps 3 and 7: refusals, malformed, wrong tag; STATUS.REMOTE.
  task automatic arm_answers();
    end_t e;
    do_reset();
    arm_session(3, '{8'h14, 8'h05});
    expect_end(CodeRefused, "RESULT(5) for M2");
    if (status.remote != 4'd5) fail($sformatf("REMOTE %0d", status.remote));
    arm_session(3, '{8'h14, 8'h38});
    expect_end(CodeRefused, "RESULT(0x38) for M2");
    if (status.remote != 4'd8) fail($sformatf("REMOTE %0d for 0x38", status.remote));
    arm_session(3, '{8'h14, 8'h10});
    expect_end(CodeRefused, "RESULT(0x10) for M2");
    if (status.remote != 4'd0) fail($sformatf("REMOTE %0d for 0x10", status.remote));
    arm_session(3, '{8'h14, 8'h00});
    expect_end(CodeFormat, "RESULT(0) for M2");
    arm_session(3, msg_fill(8'h12, 56));
    expect_end(CodeFormat, "M2 of 56");
    arm_session(3, msg_fill(8'h12, 58));
    expect_end(CodeFormat, "M2 of 58");
    arm_session(3, msg_fill(8'h12, 9));
    expect_end(CodeFormat, "M2 truncated");
    arm_session(3, msg_fill(8'h12, 57 + 128));
    expect_end(CodeFormat, "M2 of 185");
    arm_session(3, msg_fill(8'h13, 57));
    expect_end(CodeFormat, "M2 with type 0x13");
    arm_session(3, msg_fill(8'h14, 3));
    expect_end(CodeFormat, "RESULT of 3 bytes");
    arm_session(1);
    expect_end(CodeMac, "T_H wrong byte 0");
    arm_session(0, '{}, '{8'h14, 8'h07});
    expect_end(CodeRefused, "RESULT(7) for M3");
    if (status.remote != 4'd7) fail($sformatf("REMOTE %0d", status.remote));
    arm_session(0, '{}, msg_fill(8'h14, 3));
    expect_end(CodeFormat, "M4 of 3 bytes");
    arm_session(0, '{}, '{8'h14});
    expect_end(CodeFormat, "M4 truncated");
    arm_session(0, '{}, msg_fill(8'h12, 57));
    expect_end(CodeFormat, "M2 for M4");
    if (sk_loads != 0) fail("session key after a failed session");
    arm_good_one("after bad answers");
  endtask

  // Constant-time compare at the ARM: KEY_DONE to END with T_H wrong in the
  // first or last byte.
  task automatic arm_ct(input int count);
    end_t e;
    int unsigned d_first = 0, d_last = 0;
    do_reset();
    for (int i = 0; i < count; i++) begin
      arm_session(1);
      wait_end(e);
      if (e.code != CodeMac) fail($sformatf("T_H byte 0 wrong: code %0d", e.code));
      if (i == 0) d_first = e.cycle - a_kd_cycle;
      else if (e.cycle - a_kd_cycle != d_first) fail("byte-0 mismatch timing varies");
      arm_session(2);
      wait_end(e);
      if (e.code != CodeMac) fail($sformatf("T_H byte 31 wrong: code %0d", e.code));
      if (i == 0) d_last = e.cycle - a_kd_cycle;
      else if (e.cycle - a_kd_cycle != d_last) fail("byte-31 mismatch timing varies");
      repeat (3) @(negedge clk);
    end
    $display("MEASURE auth_fsm_arm_cmp_cycles first %0d last %0d", d_first, d_last);
    if (d_first != d_last) fail($sformatf("decision timing differs: %0d, %0d", d_first, d_last));
  endtask

  task automatic arm_timeouts();
    end_t e;
    int unsigned t0, n0;
    do_reset();
    rng_on = 1'b0;
    arm_start();
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutRng) fail($sformatf("rng timeout code %0d", e.code));
    check_dur(t0, e.cycle, cfg.rng_timeout, "RNG_TIMEOUT");
    rng_on   = 1'b1;
    // TX_WAIT: no strobe.
    done_min = 100000;
    done_max = 100000;
    rng_words.delete();
    arm_start();
    wait_rng4(s_ra);
    expect_msg(msg_m1(s_ra));
    wait_state(AU_ST_TX_WAIT);
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("TX_WAIT timeout code %0d", e.code));
    check_dur(t0, e.cycle, cfg.msg_timeout, "MSG_TIMEOUT in TX_WAIT");
    // The next M1 waits for the owed strobe.
    done_min = 1;
    done_max = 1;
    rng_words.delete();
    arm_start();
    wait_rng4(s_ra);
    expect_msg(msg_m1(s_ra));
    repeat (200) @(negedge clk);
    if (!exp_set) fail("M1 sent before the previous message's strobe");
    release_strobe();
    wait_state(AU_ST_RX);
    if (exp_set) fail("M1 not sent after the strobe");
    // RX M2 timeout.
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("RX M2 timeout code %0d", e.code));
    check_dur(t0, e.cycle, cfg.msg_timeout, "MSG_TIMEOUT in RX");
    // KEY_WAIT timeout.
    rng_words.delete();
    arm_start();
    wait_rng4(s_ra);
    expect_msg(msg_m1(s_ra));
    wait_state(AU_ST_RX);
    rx_put(msg_m2(64'h1, 128'h2, rand256()));
    wait_state(AU_ST_KEY_WAIT);
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutKey) fail($sformatf("KEY_WAIT timeout code %0d", e.code));
    check_dur(t0, e.cycle, cfg.key_timeout, "KEY_TIMEOUT");
    // RX M4 timeout.
    arm_session(0, '{}, '{});
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("RX M4 timeout code %0d", e.code));
    // TX with the link taking nothing.
    tx_block = 1'b1;
    rng_words.delete();
    arm_start();
    wait_state(AU_ST_TX);
    t0 = cycle;
    wait_end(e);
    if (e.code != CodeTimeoutMsg) fail($sformatf("TX timeout code %0d", e.code));
    check_dur(t0, e.cycle, cfg.msg_timeout, "MSG_TIMEOUT in TX");
    tx_block = 1'b0;
    arm_good_one("after timeouts");
  endtask

  task automatic arm_link();
    end_t e;
    do_reset();
    tx_status_next = 4'd6;
    tx_status_once = 1'b1;
    rng_words.delete();
    arm_start();
    wait_rng4(s_ra);
    expect_msg(msg_m1(s_ra));
    expect_end(CodeLink, "M1 link status");
    if (status.link_code != 4'd6) fail($sformatf("LINK_CODE %0d", status.link_code));
    // P1 link status.
    tx_status_next = 4'd3;
    tx_status_once = 1'b1;
    expect_msg('{8'h21});
    @(negedge clk);
    cfg.provision = 1'b1;
    @(negedge clk);
    cfg.provision = 1'b0;
    expect_end(CodeLink, "P1 link status", 1'b1);
    arm_good_one("after link failures");
  endtask

  // PROVISION (section 7.3, 15.1).
  task automatic arm_provision_one(input bytes_t answer, input int code, input string what);
    @(negedge clk);
    expect_msg('{8'h21});
    cfg.provision = 1'b1;
    @(negedge clk);
    cfg.provision = 1'b0;
    wait_state(AU_ST_RX);
    rx_put(answer);
    expect_end(code, what, 1'b1);
  endtask

  task automatic arm_provision();
    bit [255:0] k = rand256();
    bit [ 63:0] idv = {$urandom, $urandom};
    do_reset();
    arm_provision_one(msg_p2(idv, k), CodeOk, "P2");
    if (prov_loads != 1) fail($sformatf("%0d PROV_K loads for one P2", prov_loads));
    else if (prov_value != k) fail($sformatf("PROV_K %h, %h sent", prov_value, k));
    if (csr_id_h != idv) fail("ID_H not from P2");
    arm_provision_one('{8'h14, 8'h0B}, CodeRefused, "PROV_DENIED answer");
    if (status.remote != 4'd11) fail($sformatf("REMOTE %0d", status.remote));
    arm_provision_one(msg_fill(8'h22, 40), CodeFormat, "P2 of 40");
    arm_provision_one(msg_fill(8'h22, 41 + 128), CodeFormat, "P2 of 169");
    arm_provision_one(msg_fill(8'h12, 41), CodeFormat, "P2 with type 0x12");
    arm_good_one("after provisioning");
    if (prov_loads != 1) fail("PROV_K loaded by a RESULT, a malformed answer or a session");
  endtask

  // START with an alarm, self-test failure or lockout: END without a message.
  task automatic arm_start_refused();
    bit taken;
    do_reset();
    for (int ev = 0; ev < 3; ev++) begin
      int want = (ev == 0) ? CodeAlarm : (ev == 1) ? CodeSelftest : CodeLocked;
      @(negedge clk);
      alarm = (ev == 0);
      selftest_fail = (ev == 1);
      lock_locked = (ev == 2);
      rng_words.delete();
      arm_start();
      expect_end(want, $sformatf("START refused %0d", ev));
      if (rng_words.size() != 0) fail("rng taken for a refused START");
      @(negedge clk);
      cfg.provision = 1'b1;
      @(negedge clk);
      cfg.provision = 1'b0;
      expect_end(want, $sformatf("PROVISION refused %0d", ev), 1'b1);
      alarm = 1'b0;
      selftest_fail = 1'b0;
      lock_locked = 1'b0;
    end
    // IDLE takes and drops stray messages.
    rx_send(msg_m2(64'h5, 128'h6, rand256()), taken, 100);
    if (!taken) fail("ARM in IDLE did not take a stray message");
    rx_send(msg_fill(8'h14, 2), taken, 100);
    if (!taken) fail("ARM in IDLE did not take a stray RESULT");
    repeat (10) @(negedge clk);
    if (ends.size() != 0 || status.state != AU_ST_IDLE) fail("ARM acted on a stray message");
    arm_good_one("after refused STARTs");
  endtask

  // ------------------------------------------------------------ events (7.4)
  // Runs a good exchange in a fork; when the sequencer is in state 'st' for
  // the occ-th time (after 'delay' cycles in it), raises the event; the
  // exchange must end with the event's code within two cycles.

  task automatic raise_event(input int ev);
    case (ev)
      EvAlarm: alarm = 1'b1;
      EvSelftest: selftest_fail = 1'b1;
      EvAbort: cfg.abort_cmd = 1'b1;
      default: cfg.clear = 1'b1;
    endcase
  endtask

  task automatic drop_events();
    alarm = 1'b0;
    selftest_fail = 1'b0;
    cfg.abort_cmd = 1'b0;
    cfg.clear = 1'b0;
  endtask

  function automatic int ev_code(input int ev);
    case (ev)
      EvAlarm: return CodeAlarm;
      EvSelftest: return CodeSelftest;
      default: return CodeAbort;
    endcase
  endfunction

  // hold_tx: 0 the link takes bytes; 1 the byte offered in the event's
  // cycle is not taken (hold rule); 2 the link takes nothing of the message
  // (withdrawal).
  task automatic event_case(input auth_state_e st, input int occ, input int ev, input int delay,
                            input int hold_tx);
    end_t e;
    bit hit = 1'b0;
    bit refusal_sent;
    int unsigned t_ev = 0;
    int want = ev_code(ev);
    bit idle_decide = !IsArm && st == AU_ST_DECIDE && occ == 1;
    string what = $sformatf(
        "%s in %s #%0d (+%0d, hold %0d)",
        (ev == EvAlarm) ? "alarm" :
                            (ev == EvSelftest) ? "self-test" : (ev == EvAbort) ? "abort" : "clear",
        st.name(),
        occ,
        delay,
        hold_tx
    );
    refusal_sent = idle_decide && (ev == EvAlarm || ev == EvSelftest);
    do_reset();
    if ($urandom_range(1)) stalls();
    if (st == AU_ST_MID) load_delay = 400;
    if (st == AU_ST_TX) tx_stall_pct = 0;
    if (st == AU_ST_TX_WAIT) begin
      done_min = 20;
      done_max = 60;
    end
    if (!IsArm) head_key(rand256(), st != AU_ST_MID);
    fork
      begin
        if (IsArm) arm_session(0);
        else head_session(0);
        forever @(negedge clk);
      end
      begin
        int unsigned entries = 0;
        int unsigned n = 0;
        auth_state_e prev = status.state;
        if (hold_tx == 2 && occ == 1) tx_block = 1'b1;
        forever begin
          if (hold_tx == 2 && occ == 2 && status.state == (IsArm ? AU_ST_KEY_WAIT : AU_ST_RX))
            tx_block = 1'b1;
          if (status.state != prev && status.state == st) entries++;
          prev = status.state;
          if (entries == occ || ++n > 40000) break;
          @(negedge clk);
        end
        repeat (delay) @(negedge clk);
        if (hold_tx == 1 && status.state == st) begin
          tx_block = 1'b1;
          @(negedge clk);
        end
        if (status.state == st) begin
          hit = 1'b1;
          if (refusal_sent) expect_msg(msg_m4(want));
          raise_event(ev);
          t_ev = cycle;
          @(negedge clk);
          cfg.abort_cmd = 1'b0;
          cfg.clear = 1'b0;
          repeat (3) @(negedge clk);
          tx_block = 1'b0;
        end
        n = 0;
        while (ends.size() == 0 && ++n < 40000) @(negedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rx_valid = 1'b0;
    rx_last  = 1'b0;
    tx_block = 1'b0;
    if (!hit) begin
      fail($sformatf("%s: state not reached", what));
      drop_events();
      defaults();
      return;
    end
    wait_end(e);
    if (e.code != want) fail($sformatf("%s: END code %0d, %0d expected", what, e.code, want));
    if (!idle_decide && e.cycle != t_ev + 1)
      fail($sformatf("%s: END %0d cycles after the event", what, int'(e.cycle) - int'(t_ev)));
    if (!IsArm && ev == EvAbort && e.key_zeroize) fail($sformatf("%s: HEAD zeroized K", what));
    repeat (600) @(negedge clk);
    drop_events();
    if (exp_set && refusal_sent) fail($sformatf("%s: refusal %s not sent", what, hex(exp_next)));
    exp_set = 1'b0;
    if (sk_loads != 0) fail($sformatf("%s: session key loaded", what));
    if (tx_cur.size() != 0) fail($sformatf("%s: cut message not completed", what));
    if (cut_prefix.size() != 0) fail($sformatf("%s: cut without its 256-byte completion", what));
    repeat (5) @(negedge clk);
    defaults();
  endtask

  task automatic events();
    auth_state_e sts[$];
    int occs[$];
    if (!IsArm) begin
      sts = '{
          AU_ST_DECIDE,
          AU_ST_RNG,
          AU_ST_MID,
          AU_ST_MAC,
          AU_ST_TX,
          AU_ST_TX_WAIT,
          AU_ST_RX,
          AU_ST_DECIDE,
          AU_ST_MAC,
          AU_ST_CMP,
          AU_ST_TX,
          AU_ST_TX_WAIT,
          AU_ST_MAC
      };
      occs = '{1, 1, 1, 1, 1, 1, 1, 2, 2, 1, 2, 2, 3};
    end else begin
      sts = '{
          AU_ST_RNG,
          AU_ST_TX,
          AU_ST_TX_WAIT,
          AU_ST_RX,
          AU_ST_DECIDE,
          AU_ST_KEY_WAIT,
          AU_ST_MID,
          AU_ST_MAC,
          AU_ST_CMP,
          AU_ST_MAC,
          AU_ST_TX,
          AU_ST_TX_WAIT,
          AU_ST_RX,
          AU_ST_DECIDE,
          AU_ST_MAC
      };
      occs = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 3};
    end
    foreach (sts[i]) begin
      for (int ev = 0; ev < 4; ev++) begin
        int d = (sts[i] == AU_ST_DECIDE || sts[i] == AU_ST_CMP || sts[i] == AU_ST_TX) ? 0 :
            $urandom_range(
            0, 3
        );
        event_case(sts[i], occs[i], ev, d, 0);
      end
    end
  endtask

  // After a cut the next exchange's first message waits for the cut
  // message's strobe (section 7.6), which the link gives 80 cycles late.
  task automatic owed_after_cut();
    end_t e;
    bit [127:0] r2;
    int unsigned last_cut;
    do_reset();
    if (!IsArm) head_key(rand256());
    done_min = 80;
    done_max = 80;
    rng_words.delete();
    if (IsArm) begin
      arm_start();
      wait_rng4(s_ra);
      expect_msg(msg_m1(s_ra));
    end else begin
      s_ra = rand128();
      rx_put(msg_m1(s_ra));
      wait_rng4(s_rh);
      expect_msg(msg_m2(bench_id, s_rh, model_mac(AU_D1, s_ra, s_rh, bench_id, bench_key)));
    end
    while (tx_cur.size() < 5) @(negedge clk);
    cfg.abort_cmd = 1'b1;
    @(negedge clk);
    cfg.abort_cmd = 1'b0;
    wait_end(e);
    if (e.code != CodeAbort) fail($sformatf("cut by abort: code %0d", e.code));
    if (IsArm) begin
      arm_start();
      wait_rng4(r2, 4);
      if (exp_set) begin
        exp_after = msg_m1(r2);
        exp_after_set = 1'b1;
      end else expect_msg(msg_m1(r2));
      wait_state(AU_ST_RX);
    end else begin
      exp_after = msg_m4(CodeFormat);
      exp_after_set = 1'b1;
      rx_put(msg_fill(8'h11, 3));
      wait_end(e);
      if (e.code != CodeFormat) fail($sformatf("refusal after a cut: code %0d", e.code));
    end
    repeat (3) @(negedge clk);
    if (exp_set || exp_after_set) fail("message after the cut not sent");
    if (tx_msgs.size() < 2 || tx_msgs[$-1].size() != CutBytes) fail("no cut before the message");
    else begin
      last_cut = tx_last_cycle[$-1];
      if (tx_offer_cycle[$] <= last_cut + 80)
        fail($sformatf(
             "next message offered %0d cycles after the cut's last byte, strobe at 80",
             tx_offer_cycle[$] - last_cut
             ));
    end
    exp_set = 1'b0;
    defaults();
  endtask

  // Cuts in every sending step (section 7.6): after k bytes, with and
  // without a held byte in the cut cycle; withdrawal with nothing taken.
  task automatic cuts();
    // Lengths of the first and second message sent: HEAD M2, M4; ARM M1, M3.
    int lens[2];
    lens = IsArm ? '{17, 33} : '{57, 2};
    for (int m = 0; m < 2; m++) begin
      for (int ev = 0; ev < 4; ev++) begin
        int top = (lens[m] - 2 < 12) ? lens[m] - 2 : 12;
        event_case(AU_ST_TX, m + 1, ev, $urandom_range(0, top), 0);
        event_case(AU_ST_TX, m + 1, ev, $urandom_range(0, top), 1);
        event_case(AU_ST_TX, m + 1, ev, $urandom_range(0, 3), 2);
      end
    end
    owed_after_cut();
    if (tx_cuts == 0) fail("no cut seen");
    $display("%0d cuts completed, %0d offers withdrawn", tx_cuts, tx_withdrawn);
  endtask

  // HEAD: cut of P2 and of a refusal (only ABORT, CLEAR and the timeout
  // stop a refusal; an alarm does not, section 7.2).
  task automatic head_cut_more();
    end_t e;
    for (int ev = 0; ev < 4; ev++) begin
      head_setup();
      provision_en = 1'b1;
      expect_msg(msg_p2(bench_id, bench_key));
      rx_put('{8'h21});
      while (tx_cur.size() < 1 + $urandom_range(0, 30)) @(negedge clk);
      raise_event(ev);
      @(negedge clk);
      cfg.abort_cmd = 1'b0;
      cfg.clear = 1'b0;
      wait_end(e);
      drop_events();
      if (e.code != ev_code(ev)) fail($sformatf("P2 cut by event %0d: code %0d", ev, e.code));
      repeat (300) @(negedge clk);
      if (exp_set) exp_set = 1'b0;
      if (cut_prefix.size() != 0) fail("P2 cut without completion");
      // Refusal with a stalled link: alarm and self-test wait, abort cuts.
      tx_block = 1'b1;
      expect_msg(msg_m4(CodeFormat));
      rx_put(msg_fill(8'h11, 9));
      wait_state(AU_ST_TX);
      repeat (5) @(negedge clk);
      raise_event(ev);
      @(negedge clk);
      cfg.abort_cmd = 1'b0;
      cfg.clear = 1'b0;
      repeat (5) @(negedge clk);
      tx_block = 1'b0;
      wait_end(e);
      drop_events();
      if (ev == EvAlarm || ev == EvSelftest) begin
        if (e.code != CodeFormat) fail($sformatf("refusal stopped by event %0d: %0d", ev, e.code));
        repeat (5) @(negedge clk);
        if (exp_set) fail("refusal not sent whole under an alarm");
      end else if (e.code != CodeAbort) fail($sformatf("refusal abort: code %0d", e.code));
      exp_set = 1'b0;
    end
  endtask

  // ------------------------------------------------------------ rest of a cut message
  // Section 7.4, last paragraph: an END while a message is being taken drops
  // the rest of it, and a message whose first byte the ARM dropped in IDLE
  // is never parsed. The link keeps a delivered message's bytes offered
  // until taken (link specification 4.1), so after an event inside M2 or M4,
  // or a START inside a stray message, the rest still waits on the stream
  // when the next exchange reaches RX. It must be taken up to its last byte
  // and dropped there: the ARM stays in RX for its real answer.
  bit          rx_cut_done = 1'b0;
  int unsigned rx_cut_taken = 0;

  // One message offered as the link offers it: each byte held until taken,
  // back to back. Event ev (-1: none) is raised for one cycle with the byte
  // of index 'at', so that with the stream ready it is the last byte taken
  // before END. Runs beside the exchange; rx_cut_done at its end.
  task automatic rx_send_whole(input bytes_t m, input int at, input int ev);
    bit raised = 1'b0;
    bit byte_taken;
    rx_cut_taken = 0;
    rx_cut_done  = 1'b0;
    foreach (m[i]) begin
      @(negedge clk);
      if (raised) drop_events();
      raised   = 1'b0;
      rx_valid = 1'b1;
      rx_data  = m[i];
      rx_last  = (i == m.size() - 1);
      if (i == at && ev >= 0) begin
        raise_event(ev);
        raised = 1'b1;
      end
      rx_hold_until_taken(5000, byte_taken);
      if (!byte_taken) return;
      rx_cut_taken++;
    end
    @(negedge clk);
    if (raised) drop_events();
    rx_valid = 1'b0;
    rx_last = 1'b0;
    rx_cut_done = 1'b1;
  endtask

  // kind 0: an event after 'split' bytes of M2, START at once, the real M2
  // then answers and the session completes; 1: the same with no answer
  // (TIMEOUT_MSG, MSG_TIMEOUT after entering RX); 2: the cut M2 followed by
  // PROVISION, answered by P2; 3: an event after 'split' bytes of M4, START
  // at once, the session completes; 4: no event, a stray message whose first
  // byte the ARM dropped in IDLE, START after 'split' bytes of it.
  task automatic arm_rest_case(input int kind, input int split, input int ev);
    end_t e;
    bytes_t first;
    bit [255:0] prov_k;
    bit [63:0] prov_id;
    int unsigned t0, guard;
    int unsigned sk0, clr0;
    string evn = (ev == EvAlarm) ? "alarm" : (ev == EvSelftest) ? "self-test" :
        (ev == EvAbort) ? "abort" : "clear";
    string what;
    case (kind)
      0: what = $sformatf("%s after %0d of 57 bytes of M2, START", evn, split);
      1: what = $sformatf("%s after %0d of 57 bytes of M2, START, no answer", evn, split);
      2: what = $sformatf("%s after %0d of 57 bytes of M2, PROVISION", evn, split);
      3: what = $sformatf("%s after %0d of 2 bytes of M4, START", evn, split);
      default: what = $sformatf("START after %0d bytes of a stray message in IDLE", split);
    endcase
    do_reset();
    if (kind == 4) begin
      first = msg_fill(8'h12, 57);
      fork
        rx_send_whole(first, -1, -1);
      join_none
      guard = 0;
      while (rx_cut_taken < split && guard++ < 1000) @(negedge clk);
      if (ends.size() != 0 || status.state != AU_ST_IDLE)
        fail({what, ": ARM acted on the stray message in IDLE"});
    end else begin
      arm_send_m1();
      if (kind == 3) begin
        // M2, the key and M3; the ARM waits in RX for M4.
        arm_answer(0, '{}, '{});
        first = msg_m4(CodeOk);
      end else begin
        first = msg_m2(a_id, s_rh, model_mac(AU_D1, s_ra, s_rh, a_id, bench_key));
        wait_state(AU_ST_RX);
      end
      fork
        rx_send_whole(first, split - 1, ev);
      join_none
      // Confirms where the event acted: END with 'split' bytes taken.
      wait_state(AU_ST_END, 200);
      if (rx_cut_taken != split)
        fail($sformatf("%s: bench: the END came after %0d bytes", what, rx_cut_taken));
    end
    // The next exchange at once, its action in the first IDLE cycle (which
    // takes one more byte of the rest): its message out, then RX.
    sk0  = sk_loads;
    clr0 = sk_clears;
    if (kind == 2) begin
      @(negedge clk);
      expect_msg('{8'h21});
      cfg.provision = 1'b1;
      @(negedge clk);
      cfg.provision = 1'b0;
    end else arm_send_m1();
    wait_state(AU_ST_RX);
    t0 = cycle;
    // The rest is taken up to its last byte, and dropped: no DECIDE, no END.
    guard = 0;
    while (!rx_cut_done && guard++ < 2000) @(negedge clk);
    if (!rx_cut_done) fail($sformatf("%s: rest not taken (%0d bytes)", what, rx_cut_taken));
    repeat (3) @(negedge clk);
    if (kind != 4) begin
      if (ends.size() == 0) fail({what, ": no END for the event"});
      else begin
        e = ends.pop_front();
        if (e.code != ev_code(ev))
          fail($sformatf("%s: END code %0d, %0d expected", what, e.code, ev_code(ev)));
      end
    end
    // A case that already failed here stops, so that one failure does not
    // run into the waits of the steps after it.
    if (ends.size() != 0 || status.state != AU_ST_RX) begin
      if (ends.size() != 0)
        fail($sformatf("%s: the rest taken as the ARM's answer: END code %0d", what, ends[0].code));
      else fail($sformatf("%s: in %s after the rest, RX expected", what, status.state.name()));
      ends.delete();
      exp_set = 1'b0;
      defaults();
      return;
    end
    case (kind)
      1: begin
        wait_end(e);
        if (e.code != CodeTimeoutMsg)
          fail($sformatf("%s: END code %0d, TIMEOUT_MSG expected", what, e.code));
        check_dur(t0, e.cycle, cfg.msg_timeout, {what, ": MSG_TIMEOUT in RX"});
      end
      2: begin
        prov_k  = rand256();
        prov_id = {$urandom, $urandom};
        rx_put(msg_p2(prov_id, prov_k));
        expect_end(CodeOk, what, 1'b1);
        if (prov_value != prov_k)
          fail($sformatf("%s: PROV_K %h, %h sent", what, prov_value, prov_k));
        if (csr_id_h != prov_id) fail({what, ": ID_H not from P2"});
      end
      default: begin
        arm_answer(0);
        wait_end(e);
        if (e.code != CodeOk)
          fail($sformatf("%s: END code %0d after the real answer", what, e.code));
        check_req(2, AU_D3, s_ra, s_rh, a_id, {what, ": SK"});
        if (sk_loads != sk0 + 1) fail($sformatf("%s: %0d SK loads", what, sk_loads - sk0));
        else if (sk_value != model_mac(AU_D3, s_ra, s_rh, a_id, bench_key))
          fail({what, ": SK load with another value than the MAC SK"});
        if (sk_clears == clr0) fail({what, ": no session key port clear at START"});
      end
    endcase
    exp_set = 1'b0;
    defaults();
  endtask

  task automatic arm_rest();
    // The first IDLE cycle takes one byte of the rest, so 54 of 57 leaves
    // two for RX; the rest of M4 (one byte) is always dropped in IDLE.
    int splits[$] = '{1, 31, 54};
    arm_rest_case(1, 5, EvAbort);
    arm_rest_case(2, 16, EvClear);
    arm_rest_case(2, 40, EvAlarm);
    arm_rest_case(4, 5, -1);
    arm_rest_case(4, 40, -1);
    arm_rest_case(0, 5, EvAbort);
    for (int ev = 0; ev < 4; ev++) begin
      foreach (splits[i]) arm_rest_case(0, splits[i], ev);
      arm_rest_case(3, 1, ev);
    end
  endtask

  // Lockout: a lockout starting at a counting END zeroizes K and the
  // session key port in that END cycle (checked by the END monitor); the
  // HEAD then answers NOKEY until a new key.
  task automatic lockout();
    end_t e;
    if (IsArm) begin
      do_reset();
      lock_fire = 1'b1;
      arm_session(1);
      wait_end(e);
      if (!e.lock_start || !e.key_zeroize) fail("ARM lockout END without zeroize");
      lock_locked = 1'b1;
      arm_start();
      expect_end(CodeLocked, "START during a lockout");
      lock_locked = 1'b0;
      lock_fire   = 1'b0;
      arm_good_one("after a lockout");
      return;
    end
    head_setup();
    lock_fire = 1'b1;
    head_request(msg_fill(8'h11, 3), CodeFormat, "lockout failure");
    lock_locked = 1'b1;
    head_request(msg_m1(rand128()), CodeLocked, "M1 during a lockout");
    provision_en = 1'b1;
    head_request('{8'h21}, CodeLocked, "P1 during a lockout");
    provision_en = 1'b0;
    // A malformed message still counts (row 8) during a lockout.
    head_request(msg_fill(8'h13, 33), CodeFormat, "malformed during a lockout");
    lock_locked = 1'b0;
    lock_fire   = 1'b0;
    head_request(msg_m1(rand128()), CodeNokey, "M1 after a lockout, no new key");
    head_key(rand256());
    head_good_one("after a lockout and a new key");
  endtask

  // Reset in operation at random cycles of an exchange.
  task automatic resets(input int count);
    for (int i = 0; i < count; i++) begin
      int unsigned at = $urandom_range(1, 700);
      do_reset();
      if (!IsArm) head_key(rand256());
      stalls();
      fork
        begin
          if (IsArm) arm_good_one("reset");
          else head_good_one("reset");
        end
        begin
          repeat (at) @(negedge clk);
        end
      join_any
      disable fork;
      rx_valid = 1'b0;
      rx_last  = 1'b0;
      exp_set  = 1'b0;
      sk_loads = 0;
      do_reset();
      defaults();
      if (tx_valid || rng_ready || status.busy) fail("outputs not idle after reset");
      if (!IsArm) head_key(rand256());
      if (IsArm) arm_good_one("after reset");
      else head_good_one("after reset");
      sk_loads = 0;
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    int count;
    if (!$value$plusargs("test=%s", test)) test = "good";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("count=%d", count)) count = 8;
    rst_n = 1'b0;
    idle_inputs();
    defaults();
    id_h = '0;
    case (test)
      "good":
      if (IsArm) arm_good(count, 1'b0);
      else head_good(count, 1'b0);
      "stalls":
      if (IsArm) arm_good(count, 1'b1);
      else head_good(count, 1'b1);
      "timing": if (!IsArm) head_timing();
      "rows": if (!IsArm) head_rows();
      "m3": if (!IsArm) head_m3_bad();
      "answers": if (IsArm) arm_answers();
      "provision": if (IsArm) arm_provision();
      "start": if (IsArm) arm_start_refused();
      "ct":
      if (IsArm) arm_ct(count);
      else head_ct(count);
      "timeout":
      if (IsArm) arm_timeouts();
      else head_timeouts();
      "link":
      if (IsArm) arm_link();
      else head_link();
      "events": events();
      "cut": begin
        cuts();
        if (!IsArm) head_cut_more();
      end
      "rest": if (IsArm) arm_rest();
      "lockout": lockout();
      "reset": resets(count);
      default: fail($sformatf("unknown test %s", test));
    endcase
    repeat (5) @(negedge clk);
    $display("%0d messages sent, %0d MAC requests in the last exchange", tx_count, reqs.size());
    if (tx_count == 0) fail("no message checked");
    `TB_FINISH
  end
endmodule
