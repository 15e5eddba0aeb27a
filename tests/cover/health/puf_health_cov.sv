// Cover points of the health monitor's test plan (health specification
// section 17): every test's fail and window, the limits of sections 5 and 9,
// stream stalls, every ERR case of section 9.3, alarm, interrupt and reset.
module puf_health_cov
  import puf_health_pkg::*;
(
    input logic                       clk_i,
    // The reset is the properties' disable condition and the event of the
    // reset cover point.
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                       wb_cyc_i,
    input logic                       wb_stb_i,
    input logic                       wb_we_i,
    // Byte lanes of the address and the upper data bits decide no ERR case.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  HEALTH_ADDR_W-1:0] wb_adr_i,
    input logic [  HEALTH_WORD_W-1:0] wb_dat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                3:0] wb_sel_i,
    input logic                       wb_err_o,
    input logic                       irq_o,
    input logic                       alarm_o,
    input logic                       healthy_o,
    input logic                       resp_valid_i,
    input logic                       resp_ready_i,
    input logic                       evt_valid_i,
    input logic                       evt_stage2_i,
    input logic [ HEALTH_N_TESTS-1:0] en_i,
    input logic [ HEALTH_N_TESTS-1:0] en_next_i,
    input logic                       clear_i,
    input logic [ HEALTH_N_TESTS-1:0] alarm_clear_i,
    input logic [ HEALTH_N_TESTS-1:0] fail_i,
    input logic [ HEALTH_N_TESTS-1:0] window_i,
    input logic [ HEALTH_N_TESTS-1:0] cause_i,
    input logic [                1:0] scope_i,
    input logic [   HEALTH_RUN_W-1:0] cutoff_i,
    input logic [  HEALTH_LOG2_W-1:0] prop_log2_i,
    input logic [ HEALTH_COUNT_W-1:0] prop_low_i,
    input logic [ HEALTH_COUNT_W-1:0] prop_high_i,
    input logic [ HEALTH_COUNT_W-1:0] prop_count_i,
    input logic [  HEALTH_LOG2_W-1:0] scr_log2_i,
    input logic [ HEALTH_COUNT_W-1:0] scr_low_i,
    input logic [ HEALTH_COUNT_W-1:0] scr_high_i,
    input logic [ HEALTH_COUNT_W-1:0] scr_count_i,
    input logic [HEALTH_REPEAT_W-1:0] repeat_k_i,
    input logic                       grp_valid_i,
    input logic                       grp_first_i,
    input logic                       grp_last_i
);

  // ERR classes of section 9.3, decided here from the request and CTRL.EN.
  typedef enum logic [2:0] {
    REQ_OK         = 3'd0,
    REQ_UNMAPPED   = 3'd1,
    REQ_PARTIAL    = 3'd2,
    REQ_READ_ONLY  = 3'd3,
    REQ_CFG_LOCKED = 3'd4,
    REQ_ILLEGAL    = 3'd5
  } cov_req_e;

  logic           cov_accept;
  logic           cov_transfer;
  logic           cov_transfer_q;
  logic           cov_stall_q;
  logic     [5:0] cov_word_adr;
  logic           cov_unmapped;
  logic           cov_read_only;
  logic           cov_cfg_locked;
  logic           cov_illegal;
  cov_req_e       cov_req_class;
  cov_req_e       cov_req_class_q;
  logic           cov_irq_q;
  logic           cov_healthy_q;
  logic           cov_alarm_q;

  assign cov_accept = wb_cyc_i && wb_stb_i;
  assign cov_transfer = resp_valid_i && resp_ready_i;
  assign cov_word_adr = wb_adr_i[7:2];
  // Unmapped: 0x34 .. 0x3C and 0x6C .. 0xFC (word addresses 13 .. 15, 27 ..).
  assign cov_unmapped = (cov_word_adr >= 6'd13 && cov_word_adr <= 6'd15) || (cov_word_adr >= 6'd27);
  // Read-only: ID, STATUS and the statistics 0x40 .. 0x68.
  assign cov_read_only = (cov_word_adr == 6'd0) || (cov_word_adr == 6'd2) ||
      (cov_word_adr >= 6'd16 && cov_word_adr <= 6'd26);

  always_comb begin
    cov_cfg_locked = 1'b0;
    cov_illegal = 1'b0;
    unique case (cov_word_adr)
      6'd5: begin
        cov_cfg_locked = en_i[HEALTH_TEST_REP];
        cov_illegal = wb_dat_i[15:0] < 16'd2;
      end
      6'd6: begin
        cov_cfg_locked = en_i[HEALTH_TEST_PROP];
        cov_illegal = (wb_dat_i[4:0] < 5'd9) || (wb_dat_i[4:0] > 5'd16);
      end
      6'd7, 6'd8: cov_cfg_locked = en_i[HEALTH_TEST_PROP];
      6'd9: begin
        cov_cfg_locked = en_i[HEALTH_TEST_STUCK];
        cov_illegal = wb_dat_i[7:0] < 8'd2;
      end
      6'd10: begin
        cov_cfg_locked = en_i[HEALTH_TEST_SCREEN];
        cov_illegal = (wb_dat_i[4:0] < 5'd4) || (wb_dat_i[4:0] > 5'd16) || (wb_dat_i[9:8] == 2'd0);
      end
      6'd11, 6'd12: cov_cfg_locked = en_i[HEALTH_TEST_SCREEN];
      default: ;
    endcase
  end

  always_comb begin
    if (!cov_accept) begin
      cov_req_class = REQ_OK;
    end else if (cov_unmapped) begin
      cov_req_class = REQ_UNMAPPED;
    end else if (wb_we_i && (wb_sel_i != 4'hF)) begin
      cov_req_class = REQ_PARTIAL;
    end else if (wb_we_i && cov_read_only) begin
      cov_req_class = REQ_READ_ONLY;
    end else if (wb_we_i && cov_cfg_locked) begin
      cov_req_class = REQ_CFG_LOCKED;
    end else if (wb_we_i && cov_illegal) begin
      cov_req_class = REQ_ILLEGAL;
    end else begin
      cov_req_class = REQ_OK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_req_class_q <= REQ_OK;
      cov_transfer_q <= 1'b0;
      cov_stall_q <= 1'b0;
      cov_irq_q <= 1'b0;
      cov_healthy_q <= 1'b0;
      cov_alarm_q <= 1'b0;
    end else begin
      cov_req_class_q <= cov_req_class;
      cov_transfer_q <= cov_transfer;
      cov_stall_q <= resp_valid_i && !resp_ready_i;
      cov_irq_q <= irq_o;
      cov_healthy_q <= healthy_o;
      cov_alarm_q <= alarm_o;
    end
  end

  // Each test fails and completes a window (sections 5 and 6).
  c_fail_rep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fail_i[HEALTH_TEST_REP]);
  c_fail_prop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fail_i[HEALTH_TEST_PROP]);
  c_fail_stuck :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fail_i[HEALTH_TEST_STUCK]);
  c_fail_screen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fail_i[HEALTH_TEST_SCREEN]);
  c_window_rep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_i[HEALTH_TEST_REP]);
  c_window_prop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_i[HEALTH_TEST_PROP]);
  c_window_stuck :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_i[HEALTH_TEST_STUCK]);
  c_window_screen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_i[HEALTH_TEST_SCREEN]);

  // Repetition cutoff at its minimum, its reset value and beyond one word.
  c_rep_fail_cutoff_min :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fail_i[HEALTH_TEST_REP] && (cutoff_i == 16'd2));
  c_rep_fail_cutoff_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fail_i[HEALTH_TEST_REP] && (cutoff_i == 16'd21));
  c_rep_fail_cutoff_over_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fail_i[HEALTH_TEST_REP] && (cutoff_i > 16'd32));

  // Proportion: the smallest and largest window, each limit at, below and above.
  c_prop_window_w512 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_PROP] && (prop_log2_i == 5'd4));
  c_prop_window_w65536 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_PROP] && (prop_log2_i == 5'd11));
  c_prop_count_at_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_PROP] && (prop_count_i == prop_low_i) && (prop_low_i <= prop_high_i));
  c_prop_count_at_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_PROP] && (prop_count_i == prop_high_i) && (prop_low_i <= prop_high_i));
  c_prop_count_below_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_PROP] && (prop_count_i + 17'd1 == prop_low_i));
  c_prop_count_above_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_PROP] && (prop_count_i == prop_high_i + 17'd1));

  // Screen rate: each scope, the smallest and largest window, each limit.
  c_scr_window_scope_stage1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scope_i == 2'd1));
  c_scr_window_scope_stage2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scope_i == 2'd2));
  c_scr_window_scope_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scope_i == 2'd3));
  c_scr_window_n16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scr_log2_i == 5'd4));
  c_scr_window_n65536 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scr_log2_i == 5'd16));
  c_scr_count_at_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scr_count_i == scr_low_i) && (scr_low_i <= scr_high_i));
  c_scr_count_at_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scr_count_i == scr_high_i) && (scr_low_i <= scr_high_i));
  c_scr_count_below_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scr_count_i + 17'd1 == scr_low_i));
  c_scr_count_above_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_i[HEALTH_TEST_SCREEN] && (scr_count_i == scr_high_i + 17'd1));

  // Stuck: K at its minimum and reset value; a one-word group.
  c_stuck_fail_k_min :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fail_i[HEALTH_TEST_STUCK] && (repeat_k_i == 8'd2));
  c_stuck_fail_k_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fail_i[HEALTH_TEST_STUCK] && (repeat_k_i == 8'd3));
  c_stuck_one_word_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grp_valid_i && grp_first_i && grp_last_i);

  // Streams: a word held under back-pressure, words every cycle, events of
  // each stage.
  c_resp_stall_then_transfer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_stall_q && cov_transfer);
  c_resp_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_transfer_q && cov_transfer);
  c_evt_stage1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_i && !evt_stage2_i);
  c_evt_stage2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_i && evt_stage2_i);

  // Every ERR case of section 9.3, answered with ERR.
  c_err_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (cov_req_class_q == REQ_UNMAPPED) && wb_err_o);
  c_err_partial_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (cov_req_class_q == REQ_PARTIAL) && wb_err_o);
  c_err_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (cov_req_class_q == REQ_READ_ONLY) && wb_err_o);
  c_err_config_enabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (cov_req_class_q == REQ_CFG_LOCKED) && wb_err_o);
  c_err_illegal_value :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (cov_req_class_q == REQ_ILLEGAL) && wb_err_o);

  // Enables, CLEAR and alarm clears while words pass (sections 4, 6 and 7).
  c_enable_change_in_transfer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (en_next_i != en_i) && cov_transfer);
  c_clear_in_transfer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && cov_transfer);
  c_alarm_clear_of_set_cause :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(alarm_clear_i & cause_i));
  c_fail_with_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(alarm_clear_i & fail_i));
  c_irq_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o && !cov_irq_q);
  c_irq_fall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !irq_o && cov_irq_q);
  c_healthy_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) healthy_o && !cov_healthy_q);
  c_healthy_fall_at_alarm :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !healthy_o && cov_healthy_q && alarm_o && !cov_alarm_q);

  // Reset asserted while a test is enabled (section 11); the time guard skips
  // the reset held from time zero.
  c_reset_in_operation :
  cover property (@(negedge rst_ni) ($time > 0) && (en_i != '0));

endmodule
