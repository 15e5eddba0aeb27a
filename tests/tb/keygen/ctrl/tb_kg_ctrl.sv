// Controller-fed key generator bench: sojourn_puf (ROUTE = stream) with the
// behavioural macro over the C delay model feeds puf_keygen's response
// stream. One enrollment, then reconstructions of the same program under
// fresh noise streams, and reconstructions on another chip; every outcome is
// compared with the key generator's C model applied to the words that the
// controller's C model predicts for the same noise stream.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_kg_ctrl
  import tb_top_pkg::*;
  import tb_kg_pkg::*;
#(
    parameter int unsigned REP_LEN   = 5,
    parameter int unsigned N_STAGES  = 64,
    parameter int unsigned MAX_VOTES = 1023
);

  localparam int unsigned RespWords = 8 * REP_LEN;
  localparam int unsigned HelperWords = RespWords + 3;
  localparam int unsigned FifoDepth = 8;
  // One PUSH per FIFO depth of words, so that every group commits whole.
  localparam int unsigned GroupWords = FifoDepth;
  localparam int unsigned Groups = RespWords / GroupWords;
  localparam int unsigned ChalWords = (N_STAGES + 31) / 32;
  // Tuned noise of the controller's reliability measurement (bare-arbiter
  // reliability 95.81 % at delay 12).
  localparam real SigmaNoise = 0.7506;

  localparam bit [11:0] CAdrCtrl = 12'h010;
  localparam bit [11:0] CAdrStatus = 12'h014;
  localparam bit [11:0] CAdrIrqStatus = 12'h018;
  localparam bit [11:0] CAdrIrqEnable = 12'h01C;
  localparam bit [11:0] CAdrEvalCount = 12'h024;
  localparam bit [11:0] CAdrRoute = 12'h030;
  localparam bit [11:0] CAdrChallenge = 12'h040;
  localparam bit [11:0] CAdrPoly = 12'h060;
  localparam bit [11:0] CAdrProg = 12'h400;

  localparam bit [11:0] KAdrCtrl = 12'h010;
  localparam bit [11:0] KAdrStatus = 12'h014;
  localparam bit [11:0] KAdrIrqStatus = 12'h018;
  localparam bit [11:0] KAdrIrqEnable = 12'h01C;
  localparam bit [11:0] KAdrKeyId = 12'h020;
  localparam bit [11:0] KAdrRespTimeout = 12'h024;
  localparam bit [11:0] KAdrCorrections = 12'h02C;
  localparam bit [11:0] KAdrHelper = 12'h400;
  localparam bit [31:0] KCtrlEnroll = 32'h1;
  localparam bit [31:0] KCtrlReconstruct = 32'h2;

  localparam int ErrNone = 0;
  localparam int ErrDecode = 2;
  localparam int ErrCheck = 3;

  logic                  clk = 1'b0;
  logic                  rst_ni = 1'b0;
  longint                cycle_q = 0;

  // Controller bus.
  logic                  c_cyc;
  logic                  c_stb;
  logic                  c_we;
  logic   [        11:0] c_adr;
  logic   [        31:0] c_dat_m2s;
  logic   [         3:0] c_sel;
  logic   [        31:0] c_dat_s2m;
  logic                  c_ack;
  logic                  c_err;
  logic                  c_stall;
  logic                  c_irq;
  // Key generator bus.
  logic                  k_cyc;
  logic                  k_stb;
  logic                  k_we;
  logic   [        11:0] k_adr;
  logic   [        31:0] k_dat_m2s;
  logic   [         3:0] k_sel;
  logic   [        31:0] k_dat_s2m;
  logic                  k_ack;
  logic                  k_err;
  logic                  k_stall;
  logic                  k_irq;
  logic   [N_STAGES-1:0] puf_challenge;
  logic                  puf_delay_sel;
  logic                  puf_launch;
  logic                  puf_r1;
  logic                  puf_r2;
  logic                  puf_r3;
  logic                  puf_done;
  logic                  resp_valid;
  logic                  resp_ready;
  logic   [        31:0] resp_data;
  logic                  resp_last;
  logic                  evt_valid;
  logic                  evt_reliable;
  logic                  evt_stage2;
  logic                  rng_valid;
  logic                  rng_ready;
  logic   [        31:0] rng_data;
  logic                  key_valid;
  logic   [       255:0] key;
  logic                  key_ack = 1'b0;

  sojourn_puf #(
      .N_STAGES       (N_STAGES),
      .EVAL_CYCLES    (4),
      .MAX_VOTES      (MAX_VOTES),
      .PROG_DEPTH     (32),
      .RESP_FIFO_DEPTH(FifoDepth)
  ) u_ctrl (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .wb_cyc_i       (c_cyc),
      .wb_stb_i       (c_stb),
      .wb_we_i        (c_we),
      .wb_adr_i       (c_adr),
      .wb_dat_i       (c_dat_m2s),
      .wb_sel_i       (c_sel),
      .wb_dat_o       (c_dat_s2m),
      .wb_ack_o       (c_ack),
      .wb_err_o       (c_err),
      .wb_stall_o     (c_stall),
      .irq_o          (c_irq),
      .puf_challenge_o(puf_challenge),
      .puf_delay_sel_o(puf_delay_sel),
      .puf_launch_o   (puf_launch),
      .puf_r1_i       (puf_r1),
      .puf_r2_i       (puf_r2),
      .puf_r3_i       (puf_r3),
      .puf_done_i     (puf_done),
      .resp_valid_o   (resp_valid),
      .resp_ready_i   (resp_ready),
      .resp_data_o    (resp_data),
      .resp_last_o    (resp_last),
      .evt_valid_o    (evt_valid),
      .evt_reliable_o (evt_reliable),
      .evt_stage2_o   (evt_stage2)
  );

  puf_keygen #(
      .REP_LEN(REP_LEN)
  ) u_kg (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .wb_cyc_i    (k_cyc),
      .wb_stb_i    (k_stb),
      .wb_we_i     (k_we),
      .wb_adr_i    (k_adr),
      .wb_dat_i    (k_dat_m2s),
      .wb_sel_i    (k_sel),
      .wb_dat_o    (k_dat_s2m),
      .wb_ack_o    (k_ack),
      .wb_err_o    (k_err),
      .wb_stall_o  (k_stall),
      .irq_o       (k_irq),
      .resp_valid_i(resp_valid),
      .resp_ready_o(resp_ready),
      .resp_data_i (resp_data),
      .resp_last_i (resp_last),
      .rng_valid_i (rng_valid),
      .rng_ready_o (rng_ready),
      .rng_data_i  (rng_data),
      .alarm_i     (1'b0),
      .key_valid_o (key_valid),
      .key_o       (key),
      .key_ack_i   (key_ack)
  );

  tb_wb_master u_wb_ctrl (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .cycle_i   (cycle_q),
      .wb_cyc_o  (c_cyc),
      .wb_stb_o  (c_stb),
      .wb_we_o   (c_we),
      .wb_adr_o  (c_adr),
      .wb_dat_o  (c_dat_m2s),
      .wb_sel_o  (c_sel),
      .wb_dat_i  (c_dat_s2m),
      .wb_ack_i  (c_ack),
      .wb_err_i  (c_err),
      .wb_stall_i(c_stall)
  );

  tb_wb_master u_wb_kg (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .cycle_i   (cycle_q),
      .wb_cyc_o  (k_cyc),
      .wb_stb_o  (k_stb),
      .wb_we_o   (k_we),
      .wb_adr_o  (k_adr),
      .wb_dat_o  (k_dat_m2s),
      .wb_sel_o  (k_sel),
      .wb_dat_i  (k_dat_s2m),
      .wb_ack_i  (k_ack),
      .wb_err_i  (k_err),
      .wb_stall_i(k_stall)
  );

  tb_puf_macro #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(4)
  ) u_macro (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle_q),
      .challenge_i(puf_challenge),
      .delay_sel_i(puf_delay_sel),
      .launch_i   (puf_launch),
      .r1_o       (puf_r1),
      .r2_o       (puf_r2),
      .r3_o       (puf_r3),
      .done_o     (puf_done)
  );

  tb_kg_stream_src u_rng (
      .clk_i  (clk),
      .cycle_i(cycle_q),
      .ready_i(rng_ready),
      .valid_o(rng_valid),
      .data_o (rng_data),
      .last_o ()
  );

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 10)
  `TB_WATCHDOG(clk, 40_000_000)

  longint unsigned seed_state = 64'd1;
  chandle kg_model = null;
  chandle ctrl_model = null;

  // ---- response stream monitor ---------------------------------------------
  // Every word the key generator takes is checked against the controller
  // model's prediction, with its last flag.
  int unsigned words_taken = 0;
  int unsigned lasts_taken = 0;
  int unsigned model_words = 0;

  always @(posedge clk) begin
    if (rst_ni && resp_valid === 1'b1 && resp_ready === 1'b1) begin
      if (ctrl_model == null || words_taken >= model_words) begin
        fail($sformatf(
             "response word %0d beyond the controller model's %0d", words_taken, model_words));
      end else if (resp_data !== 32'(pm_dpi_word(
              ctrl_model, int'(words_taken)
          )) || int'(resp_last) != pm_dpi_word_last(
              ctrl_model, int'(words_taken)
          )) begin
        fail($sformatf(
             "response word %0d %h last %b, controller model %h last %0d",
             words_taken,
             resp_data,
             resp_last,
             32'(pm_dpi_word(
                 ctrl_model, int'(words_taken)
             )),
             pm_dpi_word_last(
                 ctrl_model, int'(words_taken)
             )
             ));
      end
      words_taken++;
      if (resp_last === 1'b1) lasts_taken++;
    end
  end

  // ---- key port monitor ------------------------------------------------------
  // key_o is 0 while key_valid_o is low but in the cycle after a start dropped
  // an unacknowledged key, where it still holds that key, and it never changes
  // at an edge at which the consumer may take it (key generator specification
  // section 14).
  int unsigned releases = 0;
  bit [255:0] released_key = '0;
  bit key_valid_q = 1'b0;
  bit [255:0] key_q = '0;
  bit ack_q = 1'b0;

  always @(negedge clk) begin
    if (rst_ni === 1'b1) begin
      if ($isunknown(key_valid)) fail("key_valid_o unknown");
      if (key_valid_q && !ack_q && key !== key_q) begin
        fail("key_o changed at an edge at which the consumer may take it");
      end
      if (key_valid !== 1'b1 && key !== '0 && !(key_valid_q && !ack_q)) begin
        fail("key_o not 0 while key_valid_o is low");
      end
      if (key_valid === 1'b1 && !key_valid_q) begin
        releases++;
        released_key = key;
      end
    end
    ack_q = key_ack === 1'b1 && key_valid === 1'b1;
    key_valid_q = key_valid === 1'b1;
    key_q = key;
  end

  // The consumer takes each key a few cycles after its release.
  always @(posedge clk) begin
    #0.1;
    key_ack = key_valid === 1'b1 && tb_kg_chance(seed_state, 200);
  end

  // ---- bus helpers -----------------------------------------------------------
  task automatic c_wr(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    u_wb_ctrl.write(adr, data, 4'hF, rsp);
    if (rsp.err) fail($sformatf("controller write %h to %h answered ERR", data, adr));
  endtask

  task automatic c_rd(input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    u_wb_ctrl.read(adr, rsp);
    if (rsp.err) fail($sformatf("controller read of %h answered ERR", adr));
    data = rsp.data;
  endtask

  task automatic k_wr(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    u_wb_kg.write(adr, data, 4'hF, rsp);
    if (rsp.err) fail($sformatf("key generator write %h to %h answered ERR", data, adr));
  endtask

  task automatic k_rd(input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    u_wb_kg.read(adr, rsp);
    if (rsp.err) fail($sformatf("key generator read of %h answered ERR", adr));
    data = rsp.data;
  endtask

  // ---- controller program ------------------------------------------------------
  // POLY, SEED, DSEL 12, VOTE, STAGE1, then Groups times STAGE2 256 and PUSH
  // (one LOOP), HALT: exactly RespWords words, the last one of each group of
  // FifoDepth words carrying last.
  int unsigned vote_mode = 2;
  int unsigned vote_early = 1;
  int unsigned vote_count = 175;
  bit [31:0] prog[$];
  bit [127:0] chal;
  bit [127:0] poly;

  function automatic void make_prog();
    prog = '{
        enc_poly(),
        enc_seed(),
        enc_dsel(12),
        enc_vote(vote_mode, vote_early != 0, vote_count),
        enc_stage1(),
        enc_stage2(32 * GroupWords),
        enc_push(),
        enc_loop(5, Groups - 1),
        enc_halt()
    };
  endfunction

  // Predicts the controller run of this chip and noise stream.
  task automatic predict(input longint chip_seed, input longint noise_seed);
    if (ctrl_model != null) pm_dpi_free(ctrl_model);
    ctrl_model = pm_dpi_run_new(int'(N_STAGES), int'(MAX_VOTES), int'(FifoDepth), 32, chip_seed,
                                noise_seed, SigmaNoise);
    if (ctrl_model == null) fail("pm_dpi_run_new returned null");
    foreach (prog[i]) pm_dpi_set_prog(ctrl_model, i, int'(prog[i]));
    for (int w = 0; w < ChalWords; w++) begin
      pm_dpi_set_chal(ctrl_model, w, int'(chal[32*w+:32]));
      pm_dpi_set_poly(ctrl_model, w, int'(poly[32*w+:32]));
    end
    pm_dpi_run(ctrl_model);
    if (pm_dpi_err(ctrl_model) != 0) begin
      fail($sformatf("controller model run error %0d", pm_dpi_err(ctrl_model)));
    end
    model_words = pm_dpi_num_words(ctrl_model);
    if (model_words != RespWords) begin
      fail($sformatf("controller model gives %0d words, expected %0d", model_words, RespWords));
    end
  endtask

  // Loads the program once (it does not change between runs).
  task automatic ctrl_setup();
    make_prog();
    foreach (prog[i]) c_wr(CAdrProg + 12'(4 * i), prog[i]);
    for (int w = 0; w < ChalWords; w++) begin
      c_wr(CAdrPoly + 12'(4 * w), poly[32*w+:32]);
      c_wr(CAdrChallenge + 12'(4 * w), chal[32*w+:32]);
    end
    c_wr(CAdrRoute, 32'h1);
    c_wr(CAdrIrqEnable, 32'h3);
    k_wr(KAdrIrqEnable, 32'h3);
  endtask

  // The true key of w for a KEY_ID: SHA-256 over the message bytes of the
  // key message (w bytes, 0x02, KEY_ID big-endian), built here from the
  // specification's layout and hashed by the model's byte-string SHA-256.
  function automatic bit [255:0] true_key(input bit [23:0] key_id);
    bit [255:0] d;
    kg_dpi_sha256_clear();
    for (int j = 0; j < RespWords; j++) begin
      bit [31:0] w = pm_dpi_word(ctrl_model, j);
      if (j == RespWords - 1) w &= 32'hFFFF_FFFF >> REP_LEN;
      for (int k = 0; k < 4; k++) kg_dpi_sha256_byte(int'(w[8*k+:8]));
    end
    kg_dpi_sha256_byte(2);
    kg_dpi_sha256_byte(int'(key_id[23:16]));
    kg_dpi_sha256_byte(int'(key_id[15:8]));
    kg_dpi_sha256_byte(int'(key_id[7:0]));
    kg_dpi_sha256_digest(d);
    return d;
  endfunction

  // One command fed by one controller run: the key generator starts first,
  // then the controller; both must end, and every observable result of the
  // key generator must equal its model's on the predicted words.
  int last_err = 0;
  bit [255:0] last_key = '0;
  longint total_evals = 0;
  int unsigned controller_runs = 0;

  task automatic fed_command(input int cmd, input longint chip_seed, input longint noise_seed,
                             input bit [23:0] key_id, input string what);
    bit [31:0] value;
    bit [255:0] model_key;
    int model_err;
    int unsigned releases_before;
    longint limit;
    predict(chip_seed, noise_seed);
    // Model: the predicted words, the rng words of an enrollment.
    kg_dpi_set_key_id(kg_model, int'(key_id));
    for (int j = 0; j < RespWords; j++) kg_dpi_push_resp(kg_model, pm_dpi_word(ctrl_model, j));
    u_rng.flush();
    u_rng.clear_stats();
    if (cmd == 0) begin
      repeat (6) begin
        bit [31:0] word = tb_kg_word(seed_state);
        kg_dpi_push_rng(kg_model, int'(word));
        u_rng.push(word, 1'b1);
      end
    end
    model_err = kg_dpi_run(kg_model, cmd);
    // Design.
    u_macro.configure(chip_seed, noise_seed, SigmaNoise, ctrl_model, pm_dpi_num_evals(ctrl_model),
                      tb_kg_next(seed_state));
    words_taken = 0;
    lasts_taken = 0;
    releases_before = releases;
    k_wr(KAdrKeyId, 32'(key_id));
    k_wr(KAdrCtrl, cmd == 0 ? KCtrlEnroll : KCtrlReconstruct);
    c_wr(CAdrCtrl, 32'h1);
    limit = cycle_q + 12 * longint'(pm_dpi_num_evals(ctrl_model)) + 200_000;
    while (!(k_irq === 1'b1 && c_irq === 1'b1)) begin
      @(posedge clk);
      if (cycle_q > limit) begin
        fail($sformatf("%s: no end by cycle %0d (%0d words taken)", what, limit, words_taken));
        return;
      end
    end
    repeat (4) @(posedge clk);
    controller_runs++;
    total_evals += pm_dpi_num_evals(ctrl_model);
    // Controller: a clean run, every predicted word taken.
    c_rd(CAdrStatus, value);
    if (value[0] || value[7:4] != 0) fail($sformatf("%s: controller STATUS %h", what, value));
    c_rd(CAdrEvalCount, value);
    if (int'(value) != pm_dpi_num_evals(ctrl_model)) begin
      fail($sformatf("%s: EVAL_COUNT %0d, model %0d", what, value, pm_dpi_num_evals(ctrl_model)));
    end
    if (words_taken != RespWords || lasts_taken != Groups) begin
      fail($sformatf(
           "%s: %0d words with %0d last flags taken, expected %0d and %0d",
           what,
           words_taken,
           lasts_taken,
           RespWords,
           Groups
           ));
    end
    c_wr(CAdrIrqStatus, 32'h3);
    // Key generator against its model.
    k_rd(KAdrStatus, value);
    last_err = int'(value[7:4]);
    if (value[0] !== 1'b0) fail({what, ": key generator BUSY after its interrupt"});
    if ((value & 32'hFFFF_FFFD) !== (32'(kg_dpi_status(kg_model)) & 32'hFFFF_FFFD)) begin
      fail($sformatf("%s: STATUS %h, model %h", what, value, kg_dpi_status(kg_model)));
    end
    if (last_err != model_err)
      fail($sformatf("%s: ERR_CODE %0d, model %0d", what, last_err, model_err));
    k_rd(KAdrCorrections, value);
    if (value !== 32'(kg_dpi_corrections(kg_model))) begin
      fail($sformatf("%s: CORRECTIONS %h, model %h", what, value, kg_dpi_corrections(kg_model)));
    end
    k_rd(KAdrIrqStatus, value);
    if (value !== {30'd0, kg_dpi_irq_error(kg_model) != 0, kg_dpi_irq_done(kg_model) != 0}) begin
      fail($sformatf("%s: IRQ_STATUS %h", what, value));
    end
    k_wr(KAdrIrqStatus, 32'h3);
    if (cmd == 0 && u_rng.transfers != 6) fail({what, ": rng words taken"});
    // Key: exactly when the model releases one, and equal to it.
    last_key = '0;
    if (kg_dpi_key_valid(kg_model) != 0) begin
      kg_dpi_key(kg_model, model_key);
      if (releases != releases_before + 1) begin
        fail($sformatf("%s: %0d key releases, expected one", what, releases - releases_before));
      end else if (released_key !== model_key) begin
        fail($sformatf("%s: released key %h, model %h", what, released_key, model_key));
      end
      last_key = model_key;
      kg_dpi_key_clear(kg_model);
    end else if (releases != releases_before) begin
      fail($sformatf("%s: a key was released with error %0d", what, last_err));
    end
    // Helper buffer against the model's.
    for (int i = 0; i < HelperWords; i++) begin
      k_rd(KAdrHelper + 12'(4 * i), value);
      if (value !== 32'(kg_dpi_read_helper(kg_model, i))) begin
        fail($sformatf(
             "%s: HELPER[%0d] %h, model %h", what, i, value, kg_dpi_read_helper(kg_model, i)));
      end
    end
  endtask

  // Enrollment, reconstructions under fresh noise on the same chip, and
  // reconstructions on other chips with the same helper data.
  task automatic test_keys(input int unsigned recons, input int unsigned others);
    longint chip_seed;
    bit [23:0] key_id;
    bit [255:0] enrolled_key;
    bit [31:0] helper[$];
    int unsigned failures = 0;
    int unsigned decode_fail = 0;
    int unsigned check_fail = 0;
    chip_seed = longint'(tb_kg_next(seed_state));
    key_id = 24'(tb_kg_next(seed_state));
    do
      chal = {tb_kg_next(seed_state), tb_kg_next(seed_state)} & ((128'(1) << N_STAGES) - 1);
    while (chal == '0);
    poly = test_poly(int'(N_STAGES));
    ctrl_setup();
    fed_command(0, chip_seed, longint'(tb_kg_next(seed_state)), key_id, "enrollment");
    if (last_err != ErrNone) fail($sformatf("enrollment ended with error %0d", last_err));
    enrolled_key = last_key;
    if (enrolled_key !== true_key(key_id)) fail("enrolled key is not SHA-256 of its message");
    for (int i = 0; i < HelperWords; i++) helper.push_back(kg_dpi_read_helper(kg_model, i));
    for (int r = 0; r < recons; r++) begin
      // The host writes its stored helper data back.
      foreach (helper[i]) begin
        k_wr(KAdrHelper + 12'(4 * i), helper[i]);
        kg_dpi_write_helper(kg_model, i, int'(helper[i]));
      end
      fed_command(1, chip_seed, longint'(tb_kg_next(seed_state)), key_id, $sformatf(
                  "reconstruction %0d", r));
      if (last_err == ErrNone) begin
        if (last_key !== enrolled_key)
          fail($sformatf("reconstruction %0d: a key other than the enrolled one", r));
      end else begin
        failures++;
        if (last_err == ErrDecode) decode_fail++;
        else if (last_err == ErrCheck) check_fail++;
        else fail($sformatf("reconstruction %0d: error %0d", r, last_err));
      end
      $display("reconstruction %0d: error %0d, CORRECTIONS %h", r, last_err, kg_dpi_corrections(
               kg_model));
    end
    for (int r = 0; r < others; r++) begin
      foreach (helper[i]) begin
        k_wr(KAdrHelper + 12'(4 * i), helper[i]);
        kg_dpi_write_helper(kg_model, i, int'(helper[i]));
      end
      fed_command(1, longint'(tb_kg_next(seed_state)), longint'(tb_kg_next(seed_state)), key_id,
                  $sformatf("other chip %0d", r));
      if (last_err != ErrDecode && last_err != ErrCheck) begin
        fail($sformatf("other chip %0d: error %0d, DECODE or CHECK expected", r, last_err));
      end
      $display("other chip %0d: error %0d", r, last_err);
    end
    $display(
        "MEASURE keygen_ctrl_recon_failures mode %0d E %0d V %0d REP_LEN %0d: %0d of %0d (DECODE %0d, CHECK %0d)",
        vote_mode, vote_early, vote_count, REP_LEN, failures, recons, decode_fail, check_fail);
    $display("MEASURE keygen_ctrl_other_chip_rejected %0d of %0d", others, others);
    $display("MEASURE keygen_ctrl_mean_evaluations_per_key %0d over %0d controller runs",
             total_evals / longint'(controller_runs), controller_runs);
  endtask

  initial begin
    int unsigned seed;
    int unsigned recons;
    int unsigned others;
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "keys";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("recons=%d", recons)) recons = 4;
    if (!$value$plusargs("others=%d", others)) others = 1;
    if (!$value$plusargs("vote=%d", vote_mode)) vote_mode = 2;
    if (!$value$plusargs("early=%d", vote_early)) vote_early = 1;
    if (!$value$plusargs("votes=%d", vote_count)) vote_count = 175;
    seed_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd3;
    u_rng.seed_state = seed_state ^ 64'h55;
    u_rng.stall_permille = 300;
    kg_model = kg_dpi_new(int'(REP_LEN));
    if (kg_model == null) fail("kg_dpi_new returned null");
    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk);
    case (test_name)
      "keys":  test_keys(recons, others);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    `TB_FINISH
  end

endmodule
