// Unit bench of the puf_auth lockout unit (authentication specification
// 7.5, 9.1, 9.2, 16.1, 16.2): CONSEC, lockout entry at FAIL_LIMIT, length
// doubling per further failure up to LOCK_SHIFT_MAX, LOCK_LEFT and the tick
// prescaler, compared in every cycle with a cycle model of section 9.2 whose
// lengths come from the C reference (auth_dpi_lock_ticks).
`timescale 1ns / 1ps
`include "tb_common.svh"

module tb_auth_lock;
  import puf_auth_pkg::*;
  import "DPI-C" function int auth_dpi_lock_ticks(
    input int n,
    input int fail_limit,
    input int lock_base,
    input int lock_shift_max
  );

  // Section 9.2: one tick is 1,024 cycles.
  localparam int unsigned TickCycles = 1024;

  logic                              clk = 1'b0;
  logic                              rst_n;
  logic                              end_valid;
  auth_code_e                        end_code;
  logic                              end_prov;
  auth_lock_cfg_t                    cfg;
  logic                              locked;
  logic                              start;
  logic            [  AU_WORD_W-1:0] left;
  logic            [AU_CONSEC_W-1:0] consec;

  // Model state (section 9.2).
  int unsigned                       m_consec;
  longint unsigned                   m_left;
  int unsigned                       m_pre;
  int unsigned                       m_starts;
  int unsigned                       cycle = 0;
  int unsigned                       checks = 0;
  int unsigned                       starts_seen = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  `TB_FAIL_DECL(cycle, 20)
  `TB_WATCHDOG(clk, 40_000_000)

  puf_auth_lock u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fsm_lock_end_i (end_valid),
      .fsm_lock_code_i(end_code),
      .fsm_lock_prov_i(end_prov),
      .csr_lock_cfg_i (cfg),
      .lock_locked_o  (locked),
      .lock_start_o   (start),
      .lock_left_o    (left),
      .lock_consec_o  (consec)
  );

  // Section 9.1: the codes that count.
  function automatic bit counts(input int code);
    case (code)
      1, 2, 3, 4, 5, 6, 11, 12: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Compare the outputs before each edge with the model's state before that
  // edge, then step the model with the inputs of the closing cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_consec = 0;
      m_left   = 0;
      m_pre    = 0;
    end else begin
      bit c, s, want_start;
      int unsigned n;
      longint unsigned ticks;
      c = end_valid && counts(int'(end_code));
      s = end_valid && (end_code == AU_OK) && !end_prov;
      n = (m_consec == 255) ? 255 : m_consec + 1;
      ticks = c ? longint'(unsigned'(auth_dpi_lock_ticks(int'(n), int'(cfg.fail_limit), int'(
                                                         cfg.lock_base), int'(cfg.shift_max)))) : 0;
      want_start = c && (ticks != 0);
      checks++;
      if (start !== want_start)
        fail($sformatf(
             "lock_start_o %b, model %b (code %0d, CONSEC %0d, n %0d, FAIL_LIMIT %0d)",
             start,
             want_start,
             end_code,
             m_consec,
             n,
             cfg.fail_limit
             ));
      if (consec !== AU_CONSEC_W'(m_consec))
        fail($sformatf("CONSEC %0d, model %0d", consec, m_consec));
      if (left !== AU_WORD_W'(m_left)) fail($sformatf("LOCK_LEFT %0d, model %0d", left, m_left));
      if (locked !== (m_left != 0))
        fail($sformatf("locked %b, LOCK_LEFT model %0d", locked, m_left));
      if (start === 1'b1) starts_seen++;
      if (want_start) begin
        m_left = ticks;
        m_pre  = 0;
        m_starts++;
      end else if (m_left != 0) begin
        m_pre++;
        if (m_pre == TickCycles) begin
          m_pre = 0;
          m_left--;
        end
      end
      if (c) m_consec = n;
      if (s) m_consec = 0;
    end
  end

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    end_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (locked !== 1'b0 || left !== '0 || consec !== '0) fail("lock state not 0 in reset");
    rst_n = 1'b1;
  endtask

  task automatic set_cfg(input int limit, input int base, input int shift);
    cfg.fail_limit = AU_CONSEC_W'(limit);
    cfg.lock_base  = AU_BASE_W'(base);
    cfg.shift_max  = AU_SHIFT_W'(shift);
    cfg.reserved   = 4'($urandom);
  endtask

  // One END cycle with the given code.
  task automatic end_with(input int code, input bit prov = 1'b0);
    @(negedge clk);
    end_valid = 1'b1;
    end_code  = auth_code_e'(code);
    end_prov  = prov;
    @(negedge clk);
    end_valid = 1'b0;
    end_code  = auth_code_e'($urandom_range(15));
    end_prov  = 1'($urandom);
  endtask

  function automatic int counting_code();
    int codes[8] = '{1, 2, 3, 4, 5, 6, 11, 12};
    return codes[$urandom_range(7)];
  endfunction

  function automatic int free_code();
    // Codes that do not count (section 9.1), 14 and 15 unused.
    int codes[7] = '{7, 8, 9, 10, 13, 14, 15};
    return codes[$urandom_range(6)];
  endfunction

  task automatic wait_unlocked();
    while (m_left != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // Entry exactly at FAIL_LIMIT for several limits, then the lockout runs out.
  task automatic test_limit();
    for (int limit = 1; limit <= 6; limit++) begin
      do_reset();
      set_cfg(limit, $urandom_range(1, 3), $urandom_range(0, 3));
      for (int i = 1; i < limit; i++) begin
        end_with(counting_code());
        repeat ($urandom_range(0, 5)) @(negedge clk);
        if (m_left != 0) fail("model locked before FAIL_LIMIT");
      end
      end_with(counting_code());
      if (m_left == 0) fail($sformatf("no lockout at FAIL_LIMIT %0d", limit));
      wait_unlocked();
    end
    // The reset values: 256 ticks at the third failure.
    do_reset();
    set_cfg(AU_FAIL_LIMIT_RESET, AU_LOCK_BASE_RESET, AU_SHIFT_MAX_RESET);
    repeat (3) end_with(counting_code());
    @(negedge clk);
    if (left !== 32'd256) fail($sformatf("LOCK_LEFT %0d at the third failure, 256 expected", left));
  endtask

  // Each further failure doubles the length up to LOCK_SHIFT_MAX, the next
  // ones keep the bound; a failure during a lockout replaces LOCK_LEFT.
  task automatic test_double();
    int unsigned want;
    do_reset();
    set_cfg(3, 256, 6);
    for (int n = 1; n <= 12; n++) begin
      end_with(counting_code());
      @(negedge clk);
      want = (n < 3) ? 0 : 256 << ((n - 3 > 6) ? 6 : n - 3);
      if (left !== want)
        fail($sformatf("failure %0d: LOCK_LEFT %0d, section 9.2 %0d", n, left, want));
      repeat ($urandom_range(0, 3000)) @(negedge clk);
    end
    // Small lengths, run out between failures so doubling without a running
    // lockout is seen too.
    do_reset();
    set_cfg(2, 1, 3);
    for (int n = 1; n <= 8; n++) begin
      end_with(counting_code());
      if (n % 2 == 0) wait_unlocked();
    end
    wait_unlocked();
    // The widest length: LOCK_BASE 0xFFFF, LOCK_SHIFT_MAX 15.
    do_reset();
    set_cfg(1, 16'hFFFF, 15);
    for (int n = 1; n <= 20; n++) end_with(counting_code());
    @(negedge clk);
    if (left !== 32'h7FFF_8000) fail($sformatf("widest lockout %h", left));
  endtask

  // During a lockout the non-counting ends (LOCKED refusals, NOKEY, ALARM,
  // SELFTEST, ABORT) and a provisioning success change nothing; a session
  // success clears CONSEC but does not end the lockout.
  task automatic test_refused();
    do_reset();
    set_cfg(2, 64, 2);
    repeat (2) end_with(counting_code());
    for (int i = 0; i < 40; i++) begin
      end_with(free_code());
      repeat ($urandom_range(0, 200)) @(negedge clk);
    end
    end_with(AU_OK, 1'b1);
    if (m_consec != 2) fail("model CONSEC changed");
    end_with(AU_OK, 1'b0);
    @(negedge clk);
    if (locked !== 1'b1) fail("a success ended the lockout");
    wait_unlocked();
    // After the clear the limit is counted from 0 again.
    end_with(counting_code());
    @(negedge clk);
    if (locked !== 1'b0) fail("lockout after one failure following a success");
    end_with(counting_code());
    @(negedge clk);
    if (locked !== 1'b1) fail("no lockout at the second failure after a success");
    wait_unlocked();
  endtask

  // LOCK_LEFT counts down one per 1,024 cycles; the prescaler restarts at a
  // lockout's start (a new start in the middle of a tick).
  task automatic test_prescale();
    int unsigned t0, t1;
    do_reset();
    set_cfg(1, 3, 0);
    end_with(counting_code());
    t0 = cycle;
    while (locked === 1'b1) @(negedge clk);
    t1 = cycle;
    if (t1 - t0 < 3 * TickCycles - 2 || t1 - t0 > 3 * TickCycles + 2)
      fail($sformatf("3-tick lockout lasted %0d cycles", t1 - t0));
    $display("MEASURE auth_lock_3tick_cycles %0d (specification %0d)", t1 - t0, 3 * TickCycles);
    for (int i = 0; i < 6; i++) begin
      end_with(counting_code());
      repeat ($urandom_range(1, 2 * TickCycles)) @(negedge clk);
    end
    wait_unlocked();
  endtask

  // CONSEC saturates at 255 and every later failure starts a lockout.
  task automatic test_saturate();
    do_reset();
    set_cfg(255, 1, 0);
    for (int i = 0; i < 300; i++) end_with(counting_code());
    @(negedge clk);
    if (consec !== 8'd255) fail($sformatf("CONSEC %0d after 300 failures", consec));
    if (m_starts != 46) fail($sformatf("%0d lockouts in the model, 46 expected", m_starts));
    end_with(AU_OK);
    @(negedge clk);
    if (consec !== 8'd0) fail("CONSEC not cleared by a success");
  endtask

  // Random ends, codes, gaps and configurations.
  task automatic test_random(input int count);
    do_reset();
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(9) == 0)
        set_cfg($urandom_range(1, 6), $urandom_range(1, 4), $urandom_range(0, 4));
      case ($urandom_range(
          3
      ))
        0: end_with(AU_OK, 1'($urandom));
        1: end_with(free_code(), 1'($urandom));
        default: end_with(counting_code(), 1'($urandom));
      endcase
      repeat ($urandom_range(0, 3000)) @(negedge clk);
    end
  endtask

  // Reset in a lockout clears everything; counting restarts.
  task automatic test_reset(input int count);
    for (int i = 0; i < count; i++) begin
      do_reset();
      set_cfg($urandom_range(1, 3), $urandom_range(1, 8), $urandom_range(0, 3));
      repeat ($urandom_range(1, 6)) end_with(counting_code());
      repeat ($urandom_range(0, 5000)) @(negedge clk);
    end
    do_reset();
    @(negedge clk);
  endtask

  initial begin
    string test;
    int unsigned seed;
    int count;
    if (!$value$plusargs("test=%s", test)) test = "limit";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("count=%d", count)) count = 100;
    rst_n = 1'b0;
    end_valid = 1'b0;
    end_code = AU_OK;
    end_prov = 1'b0;
    m_starts = 0;
    set_cfg(AU_FAIL_LIMIT_RESET, AU_LOCK_BASE_RESET, AU_SHIFT_MAX_RESET);
    case (test)
      "limit": test_limit();
      "double": test_double();
      "refused": test_refused();
      "prescale": test_prescale();
      "saturate": test_saturate();
      "random": test_random(count);
      "reset": test_reset(count);
      default: fail($sformatf("unknown test %s", test));
    endcase
    @(negedge clk);
    $display("%0d cycles compared, %0d lockout starts", checks, starts_seen);
    if (checks < 100) fail("too few cycles compared");
    `TB_FINISH
  end
endmodule
