// Unit bench of the puf_auth HMAC engine (authentication specification 6.2,
// 13, 16): midstates at a key load, two-block MACs over 41-byte messages
// against the C reference over DPI, midstate reuse, zeroize, cycle budget.
`timescale 1ns / 1ps
`include "tb_common.svh"

module tb_auth_hmac;
  import "DPI-C" function void auth_dpi_mac(
    input int domain,
    input bit [127:0] f1,
    input bit [127:0] f2,
    input bit [63:0] id_h,
    input bit [255:0] key,
    output bit [255:0] mac
  );

  // Section 13: a key load and a MAC are each at most 140 cycles.
  localparam int unsigned BudgetCycles = 140;

  logic                clk = 1'b0;
  logic                rst_n;
  logic        [255:0] key;
  logic                key_load;
  logic                mac_start;
  logic        [  7:0] domain;
  logic        [127:0] first;
  logic        [127:0] second;
  logic        [ 63:0] id_h;
  logic                key_zeroize;
  logic                session_zeroize;
  logic                busy;
  logic                mid_valid;
  logic                done;
  logic        [255:0] mac;

  int unsigned         cycle = 0;
  int unsigned         worst_load = 0;
  int unsigned         worst_mac = 0;
  int unsigned         macs_checked = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  `TB_FAIL_DECL(cycle, 20)
  `TB_WATCHDOG(clk, 2_000_000)

  puf_auth_hmac u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .keyreg_hmac_key_i         (key),
      .fsm_hmac_key_load_i       (key_load),
      .fsm_hmac_mac_start_i      (mac_start),
      .fsm_hmac_domain_i         (domain),
      .fsm_hmac_first_i          (first),
      .fsm_hmac_second_i         (second),
      .fsm_hmac_id_i             (id_h),
      .fsm_hmac_key_zeroize_i    (key_zeroize),
      .fsm_hmac_session_zeroize_i(session_zeroize),
      .hmac_fsm_busy_o           (busy),
      .hmac_fsm_mid_valid_o      (mid_valid),
      .hmac_fsm_done_o           (done),
      .hmac_fsm_mac_o            (mac)
  );

  function automatic bit [255:0] rand256();
    bit [255:0] v;
    for (int i = 0; i < 8; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  function automatic bit [127:0] rand128();
    bit [127:0] v;
    for (int i = 0; i < 4; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  // The engine's key is K | 32 zero bytes: an RFC 4231 key of at most 32
  // bytes (cases 1 to 5), zero-extended to 32 bytes, is the same HMAC key.
  function automatic bit [255:0] rfc_key(input int tc);
    bit [255:0] k = '0;
    case (tc)
      1: for (int i = 0; i < 20; i++) k[255-8*i-:8] = 8'h0b;
      2: k[255-:32] = 32'h4a656665;  // "Jefe"
      3: for (int i = 0; i < 20; i++) k[255-8*i-:8] = 8'haa;
      4: for (int i = 0; i < 25; i++) k[255-8*i-:8] = 8'(i + 1);
      default: for (int i = 0; i < 20; i++) k[255-8*i-:8] = 8'h0c;
    endcase
    return k;
  endfunction

  task automatic idle_inputs();
    key_load = 1'b0;
    mac_start = 1'b0;
    key_zeroize = 1'b0;
    session_zeroize = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (mid_valid !== 1'b0) fail("mid_valid not 0 after reset");
    if (busy !== 1'b0) fail("busy not 0 after reset");
  endtask

  // Key load: one strobe, then mid_valid within the budget.
  task automatic load_key(input bit [255:0] k);
    int unsigned start;
    @(negedge clk);
    key = k;
    key_load = 1'b1;
    start = cycle;
    @(negedge clk);
    key_load = 1'b0;
    while (mid_valid !== 1'b1) begin
      if (cycle - start > 4 * BudgetCycles) begin
        fail("mid_valid not set after a key load");
        return;
      end
      @(negedge clk);
    end
    if (cycle - start > worst_load) worst_load = cycle - start;
    if (cycle - start > BudgetCycles)
      fail($sformatf("key load took %0d cycles (budget %0d)", cycle - start, BudgetCycles));
  endtask

  // One MAC; the fields stay on the inputs until done.
  task automatic run_mac(input bit [7:0] dom, input bit [127:0] f1, input bit [127:0] f2,
                         input bit [63:0] idv, output bit [255:0] result, output bit ok);
    int unsigned start;
    ok = 1'b0;
    @(negedge clk);
    while (busy !== 1'b0) @(negedge clk);
    domain = dom;
    first = f1;
    second = f2;
    id_h = idv;
    mac_start = 1'b1;
    start = cycle;
    @(negedge clk);
    mac_start = 1'b0;
    forever begin
      if (done === 1'b1) break;
      if (cycle - start > 4 * BudgetCycles) begin
        fail("no done after mac_start");
        return;
      end
      @(negedge clk);
    end
    result = mac;
    ok = 1'b1;
    if (cycle - start > worst_mac) worst_mac = cycle - start;
    if (cycle - start > BudgetCycles)
      fail($sformatf("MAC took %0d cycles (budget %0d)", cycle - start, BudgetCycles));
    domain = 8'($urandom);
    first  = rand128();
    second = rand128();
    id_h   = {$urandom, $urandom};
  endtask

  task automatic check_mac(input bit [255:0] k, input bit [7:0] dom, input bit [127:0] f1,
                           input bit [127:0] f2, input bit [63:0] idv, input string what);
    bit [255:0] want, got;
    bit ok;
    auth_dpi_mac(int'(dom), f1, f2, idv, k, want);
    run_mac(dom, f1, f2, idv, got, ok);
    if (!ok) return;
    macs_checked++;
    if (got !== want) fail($sformatf("%s: MAC %h, model %h", what, got, want));
  endtask

  function automatic bit [7:0] rand_domain();
    case ($urandom_range(
        3
    ))
      0: return 8'hD1;
      1: return 8'hD2;
      2: return 8'hD3;
      default: return 8'($urandom);
    endcase
  endfunction

  // Worked example of specification 6.4, typed in.
  task automatic test_example();
    bit [255:0] k = 256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f;
    bit [127:0] ra = 128'h00112233445566778899aabbccddeeff;
    bit [127:0] rh = 128'h0f1e2d3c4b5a69788796a5b4c3d2e1f0;
    bit [63:0] idv = 64'h0123456789abcdef;
    bit [255:0] got;
    bit ok;
    load_key(k);
    run_mac(8'hD1, ra, rh, idv, got, ok);
    if (ok && got !== 256'h377d0e225e805bc2149f061d5894f91ba80745ace63892df8add228fbd57e55e)
      fail($sformatf("worked example T_H %h", got));
    run_mac(8'hD2, rh, ra, idv, got, ok);
    if (ok && got !== 256'h304ba0b103f198e2993cd7636312560f81bd9481a3875e6ace355a31e471f4da)
      fail($sformatf("worked example T_A %h", got));
    run_mac(8'hD3, ra, rh, idv, got, ok);
    if (ok && got !== 256'h13c8b40109aff991f2005a53e2e58ce7fb5d3535df1dd726aecd194ad4606fd7)
      fail($sformatf("worked example SK %h", got));
    macs_checked += 3;
  endtask

  // RFC 4231 keys (cases 1-5) with random 41-byte messages: several MACs
  // per key load, so the midstates are reused.
  task automatic test_rfc_keys(input int count);
    for (int tc = 1; tc <= 5; tc++) begin
      bit [255:0] k = rfc_key(tc);
      load_key(k);
      for (int i = 0; i < count; i++)
      check_mac(k, rand_domain(), rand128(), rand128(), {$urandom, $urandom}, $sformatf(
                "RFC 4231 case %0d key, MAC %0d", tc, i));
    end
  endtask

  task automatic test_random(input int count);
    for (int i = 0; i < count; i++) begin
      bit [255:0] k = rand256();
      load_key(k);
      for (int j = 0; j < 1 + $urandom_range(3); j++)
      check_mac(k, rand_domain(), rand128(), rand128(), {$urandom, $urandom}, $sformatf(
                "random key %0d MAC %0d", i, j));
      // A new key replaces the old one without a zeroize between.
    end
  endtask

  // Key zeroize clears the midstates; session zeroize during a MAC leaves
  // them, and the next MAC is right.
  task automatic test_zeroize(input int count);
    for (int i = 0; i < count; i++) begin
      bit [255:0] k = rand256();
      bit [255:0] got;
      bit ok;
      int unsigned cut;
      load_key(k);
      check_mac(k, rand_domain(), rand128(), rand128(), {$urandom, $urandom}, "before zeroize");
      // Session zeroize at a random cycle of a MAC.
      @(negedge clk);
      while (busy !== 1'b0) @(negedge clk);
      domain = 8'hD1;
      first = rand128();
      second = rand128();
      mac_start = 1'b1;
      @(negedge clk);
      mac_start = 1'b0;
      cut = $urandom_range(1, 130);
      repeat (cut) @(negedge clk);
      session_zeroize = 1'b1;
      @(negedge clk);
      session_zeroize = 1'b0;
      repeat (4) @(negedge clk);
      if (busy !== 1'b0) fail($sformatf("busy after session zeroize at MAC cycle %0d", cut));
      if (mid_valid !== 1'b1) fail("session zeroize cleared the midstates");
      check_mac(k, rand_domain(), rand128(), rand128(), {$urandom, $urandom}, $sformatf(
                "after session zeroize at cycle %0d", cut));
      // Key zeroize, idle or in a key load.
      @(negedge clk);
      if (i % 2 == 1) begin
        key = rand256();
        key_load = 1'b1;
        @(negedge clk);
        key_load = 1'b0;
        repeat ($urandom_range(1, 130)) @(negedge clk);
      end
      key_zeroize = 1'b1;
      @(negedge clk);
      key_zeroize = 1'b0;
      repeat (4) @(negedge clk);
      if (mid_valid !== 1'b0) fail("mid_valid after key zeroize");
      if (busy !== 1'b0) fail("busy after key zeroize");
      k = rand256();
      load_key(k);
      check_mac(k, rand_domain(), rand128(), rand128(), {$urandom, $urandom}, "after key zeroize");
    end
  endtask

  // Reset in a key load and in a MAC.
  task automatic test_reset(input int count);
    for (int i = 0; i < count; i++) begin
      bit [255:0] k = rand256();
      load_key(k);
      @(negedge clk);
      domain = 8'hD2;
      first = rand128();
      mac_start = 1'b1;
      @(negedge clk);
      mac_start = 1'b0;
      repeat ($urandom_range(1, 130)) @(negedge clk);
      do_reset();
      k = rand256();
      load_key(k);
      check_mac(k, rand_domain(), rand128(), rand128(), {$urandom, $urandom}, "after reset");
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    int count;
    if (!$value$plusargs("test=%s", test)) test = "example";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("count=%d", count)) count = 20;
    rst_n = 1'b0;
    idle_inputs();
    key = '0;
    domain = '0;
    first = '0;
    second = '0;
    id_h = '0;
    do_reset();
    case (test)
      "example": test_example();
      "rfc": test_rfc_keys(count);
      "random": test_random(count);
      "zeroize": test_zeroize(count);
      "reset": test_reset(count);
      default: fail($sformatf("unknown test %s", test));
    endcase
    $display("MEASURE auth_hmac_key_load_cycles %0d (specification %0d)", worst_load, BudgetCycles);
    $display("MEASURE auth_hmac_mac_cycles %0d (specification %0d)", worst_mac, BudgetCycles);
    $display("%0d MACs checked", macs_checked);
    if (macs_checked == 0) fail("no MAC checked");
    `TB_FINISH
  end
endmodule
