// System bench: the tool head (sojourn_puf with the macro model behind
// puf_selftest's multiplexer, puf_health on the response stream and the event
// port, puf_keygen on the response stream, puf_auth HEAD on the key port, the
// health alarm and the self-test flags, puf_link) and the arm (puf_link,
// puf_auth ARM, a processor with the enrolled database) on a clock up to 10 %
// off the head's, over the link bench's wired-AND line model. Bench
// processors drive every Wishbone port. Expected values come from the
// controller's, the self-test's, the key generator's, the health monitor's
// and the authentication models. The story is chosen by +test=NAME.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_system
  import tb_top_pkg::*;
  import tb_st_pkg::*;
  import tb_kg_pkg::*;
  import tb_sys_pkg::*;
#(
    parameter int unsigned N_STAGES    = 64,
    parameter int unsigned EVAL_CYCLES = 4,
    parameter int unsigned MAX_VOTES   = 1023,
    parameter int unsigned REP_LEN     = 1
);

  localparam int unsigned ProgDepth = 32;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned RespWords = 8 * REP_LEN;
  localparam int unsigned HelperWords = RespWords + 3;
  localparam int unsigned ChalWords = (N_STAGES + 31) / 32;
  localparam real SigmaNoise = 0.7506;
  localparam int unsigned NBus = 8;
  // Bus indices of the bench processors' Wishbone masters.
  localparam int BCtrl = 0;
  localparam int BSt = 1;
  localparam int BHm = 2;
  localparam int BKg = 3;
  localparam int BAh = 4;
  localparam int BLh = 5;
  localparam int BAa = 6;
  localparam int BLa = 7;
  // Link bit period in cycles (400: 1 Mbit/s at 400 MHz) and both ends'
  // message timeout: 1,000 bit periods cover the longest wait (an M2 frame of
  // 507 bit periods, its ACK and the turnaround, 10 % slow).
  int unsigned bit_cycles = 400;
  int unsigned MsgTimeout = 400_000;
  // The factory station's link rate (the provisioning) and the field's.
  int unsigned factory_bit_cycles = 40;
  int unsigned field_bit_cycles = 400;
  // Strap boots run the self-test's reset configuration (about 1.08 million
  // cycles); other boots a host-started run of the small configuration.
  bit use_strap = 1'b1;
  bit st_stage_only = 1'b0;  // host-started runs: the STAGE test of st_stage

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  logic clk_h = 1'b0;
  logic clk_a = 1'b0;
  logic rst_h_n = 1'b0;
  logic rst_a_n = 1'b0;
  longint cycle_h = 0;
  longint cycle_a = 0;
  realtime half_a_ns = 1.25;
  always #(CLK_PERIOD_NS / 2.0) clk_h = ~clk_h;
  always #(half_a_ns) clk_a = ~clk_a;
  always @(posedge clk_h) cycle_h <= cycle_h + 1;
  always @(posedge clk_a) cycle_a <= cycle_a + 1;

  `TB_FAIL_DECL(cycle_h, 10)
  `TB_WATCHDOG(clk_h, 60_000_000)

  // ---------------------------------------------------------------------------
  // Head nets
  // ---------------------------------------------------------------------------
  logic                wb_cyc                [NBus];
  logic                wb_stb                [NBus];
  logic                wb_we                 [NBus];
  logic [        11:0] wb_adr                [NBus];
  logic [        31:0] wb_dat_m2s            [NBus];
  logic [         3:0] wb_sel                [NBus];
  logic [        31:0] wb_dat_s2m            [NBus];
  logic                wb_ack                [NBus];
  logic                wb_err                [NBus];
  logic                wb_stall              [NBus];
  logic                irq                   [NBus];

  logic [N_STAGES-1:0] ctrl_challenge;
  logic                ctrl_delay_sel;
  logic                ctrl_launch;
  logic [N_STAGES-1:0] puf_challenge;
  logic                puf_delay_sel;
  logic                puf_launch;
  logic                macro_r1;
  logic                puf_r1;
  logic                puf_r2;
  logic                puf_r3;
  logic                puf_done;
  logic                resp_valid;
  logic                resp_ready;
  logic [        31:0] resp_data;
  logic                resp_last;
  logic                evt_valid;
  logic                evt_reliable;
  logic                evt_stage2;
  logic                st_auto = 1'b1;
  logic                st_busy;
  logic                st_pass;
  logic                st_fail;
  logic                hm_alarm;
  logic                hm_healthy;
  logic                kg_rng_valid;
  logic                kg_rng_ready;
  logic [        31:0] kg_rng_data;
  logic                kg_key_valid;
  logic [       255:0] kg_key;
  logic                kg_key_ack;
  logic                kg_alarm;
  logic                ah_st_fail;
  logic                provision_en = 1'b1;
  logic [        63:0] id_h = '0;
  logic                ah_rng_valid = 1'b0;
  logic                ah_rng_ready;
  logic [        31:0] ah_rng_data = '0;
  logic                ah_sk_valid;
  logic [       255:0] ah_sk;
  // Stuck r1 (a macro fault outside the self-test model's fault layer).
  bit                  r1_stuck = 1'b0;
  bit                  r1_stuck_value = 1'b1;

  // Link client streams on each side, between the link, the puf_auth and a
  // bench end point (att_*_on selects the bench end point).
  logic l_tx_valid[2], l_tx_ready[2], l_tx_last[2], l_tx_done[2];
  logic [7:0] l_tx_data  [2];
  logic [3:0] l_tx_status[2];
  logic l_rx_valid[2], l_rx_ready[2], l_rx_last[2];
  logic [7:0] l_rx_data[2];
  logic a_tx_valid[2], a_tx_ready[2], a_tx_last[2], a_tx_done[2];
  logic [7:0] a_tx_data[2];
  logic a_rx_valid[2], a_rx_ready[2];
  logic b_tx_valid[2], b_tx_last[2], b_rx_ready[2];
  logic [7:0] b_tx_data[2];
  bit att_on[2] = '{1'b0, 1'b0};
  logic link_tx[2], link_oe[2];
  logic line;

  // Arm nets.
  logic aa_rng_valid = 1'b0;
  logic aa_rng_ready;
  logic [31:0] aa_rng_data = '0;
  logic aa_sk_valid;
  logic [255:0] aa_sk;
  logic aa_key_ack;

  assign puf_r1 = r1_stuck ? r1_stuck_value : macro_r1;
  // Self-test integration note (selftest specification, section 17): busy
  // or fail is "macro not trusted", into the key generator's alarm beside
  // the health alarm, and into puf_auth's selftest_fail_i.
  assign kg_alarm = hm_alarm | st_busy | st_fail;
  assign ah_st_fail = st_busy | st_fail;

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  sojourn_puf #(
      .N_STAGES       (N_STAGES),
      .EVAL_CYCLES    (EVAL_CYCLES),
      .MAX_VOTES      (MAX_VOTES),
      .PROG_DEPTH     (ProgDepth),
      .RESP_FIFO_DEPTH(FifoDepth)
  ) u_ctrl (
      .clk_i          (clk_h),
      .rst_ni         (rst_h_n),
      .wb_cyc_i       (wb_cyc[BCtrl]),
      .wb_stb_i       (wb_stb[BCtrl]),
      .wb_we_i        (wb_we[BCtrl]),
      .wb_adr_i       (wb_adr[BCtrl]),
      .wb_dat_i       (wb_dat_m2s[BCtrl]),
      .wb_sel_i       (wb_sel[BCtrl]),
      .wb_dat_o       (wb_dat_s2m[BCtrl]),
      .wb_ack_o       (wb_ack[BCtrl]),
      .wb_err_o       (wb_err[BCtrl]),
      .wb_stall_o     (wb_stall[BCtrl]),
      .irq_o          (irq[BCtrl]),
      .puf_challenge_o(ctrl_challenge),
      .puf_delay_sel_o(ctrl_delay_sel),
      .puf_launch_o   (ctrl_launch),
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

  puf_selftest #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_st (
      .clk_i           (clk_h),
      .rst_ni          (rst_h_n),
      .wb_cyc_i        (wb_cyc[BSt]),
      .wb_stb_i        (wb_stb[BSt]),
      .wb_we_i         (wb_we[BSt]),
      .wb_adr_i        (wb_adr[BSt]),
      .wb_dat_i        (wb_dat_m2s[BSt]),
      .wb_sel_i        (wb_sel[BSt]),
      .wb_dat_o        (wb_dat_s2m[BSt]),
      .wb_ack_o        (wb_ack[BSt]),
      .wb_err_o        (wb_err[BSt]),
      .wb_stall_o      (wb_stall[BSt]),
      .irq_o           (irq[BSt]),
      .ctrl_challenge_i(ctrl_challenge),
      .ctrl_delay_sel_i(ctrl_delay_sel),
      .ctrl_launch_i   (ctrl_launch),
      .puf_challenge_o (puf_challenge),
      .puf_delay_sel_o (puf_delay_sel),
      .puf_launch_o    (puf_launch),
      .puf_r1_i        (puf_r1),
      .puf_r2_i        (puf_r2),
      .puf_r3_i        (puf_r3),
      .puf_done_i      (puf_done),
      .selftest_auto_i (st_auto),
      .selftest_busy_o (st_busy),
      .selftest_pass_o (st_pass),
      .selftest_fail_o (st_fail)
  );

  tb_st_macro #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_macro (
      .clk_i      (clk_h),
      .rst_ni     (rst_h_n),
      .cycle_i    (cycle_h),
      .challenge_i(puf_challenge),
      .delay_sel_i(puf_delay_sel),
      .launch_i   (puf_launch),
      .r1_o       (macro_r1),
      .r2_o       (puf_r2),
      .r3_o       (puf_r3),
      .done_o     (puf_done)
  );

  puf_health u_hm (
      .clk_i         (clk_h),
      .rst_ni        (rst_h_n),
      .wb_cyc_i      (wb_cyc[BHm]),
      .wb_stb_i      (wb_stb[BHm]),
      .wb_we_i       (wb_we[BHm]),
      .wb_adr_i      (wb_adr[BHm][7:0]),
      .wb_dat_i      (wb_dat_m2s[BHm]),
      .wb_sel_i      (wb_sel[BHm]),
      .wb_dat_o      (wb_dat_s2m[BHm]),
      .wb_ack_o      (wb_ack[BHm]),
      .wb_err_o      (wb_err[BHm]),
      .wb_stall_o    (wb_stall[BHm]),
      .irq_o         (irq[BHm]),
      .resp_valid_i  (resp_valid),
      .resp_ready_i  (resp_ready),
      .resp_data_i   (resp_data),
      .resp_last_i   (resp_last),
      .evt_valid_i   (evt_valid),
      .evt_reliable_i(evt_reliable),
      .evt_stage2_i  (evt_stage2),
      .alarm_o       (hm_alarm),
      .healthy_o     (hm_healthy)
  );

  // The health monitor against its cycle model in every cycle.
  tb_health_check u_hm_check (
      .clk_i         (clk_h),
      .rst_ni        (rst_h_n),
      .cycle_i       (cycle_h),
      .wb_cyc_i      (wb_cyc[BHm]),
      .wb_stb_i      (wb_stb[BHm]),
      .wb_we_i       (wb_we[BHm]),
      .wb_adr_i      (wb_adr[BHm][7:0]),
      .wb_dat_i      (wb_dat_m2s[BHm]),
      .wb_sel_i      (wb_sel[BHm]),
      .wb_dat_o      (wb_dat_s2m[BHm]),
      .wb_ack_o      (wb_ack[BHm]),
      .wb_err_o      (wb_err[BHm]),
      .wb_stall_o    (wb_stall[BHm]),
      .irq_o         (irq[BHm]),
      .resp_valid_i  (resp_valid),
      .resp_ready_i  (resp_ready),
      .resp_data_i   (resp_data),
      .resp_last_i   (resp_last),
      .evt_valid_i   (evt_valid),
      .evt_reliable_i(evt_reliable),
      .evt_stage2_i  (evt_stage2),
      .alarm_o       (hm_alarm),
      .healthy_o     (hm_healthy)
  );

  puf_keygen #(
      .REP_LEN(REP_LEN)
  ) u_kg (
      .clk_i       (clk_h),
      .rst_ni      (rst_h_n),
      .wb_cyc_i    (wb_cyc[BKg]),
      .wb_stb_i    (wb_stb[BKg]),
      .wb_we_i     (wb_we[BKg]),
      .wb_adr_i    (wb_adr[BKg]),
      .wb_dat_i    (wb_dat_m2s[BKg]),
      .wb_sel_i    (wb_sel[BKg]),
      .wb_dat_o    (wb_dat_s2m[BKg]),
      .wb_ack_o    (wb_ack[BKg]),
      .wb_err_o    (wb_err[BKg]),
      .wb_stall_o  (wb_stall[BKg]),
      .irq_o       (irq[BKg]),
      .resp_valid_i(resp_valid),
      .resp_ready_o(resp_ready),
      .resp_data_i (resp_data),
      .resp_last_i (resp_last),
      .rng_valid_i (kg_rng_valid),
      .rng_ready_o (kg_rng_ready),
      .rng_data_i  (kg_rng_data),
      .alarm_i     (kg_alarm),
      .key_valid_o (kg_key_valid),
      .key_o       (kg_key),
      .key_ack_i   (kg_key_ack)
  );

  tb_kg_stream_src u_kg_rng (
      .clk_i  (clk_h),
      .cycle_i(cycle_h),
      .ready_i(kg_rng_ready),
      .valid_o(kg_rng_valid),
      .data_o (kg_rng_data),
      .last_o ()
  );

  puf_auth #(
      .ROLE(0)
  ) u_ah (
      .clk_i          (clk_h),
      .rst_ni         (rst_h_n),
      .wb_cyc_i       (wb_cyc[BAh]),
      .wb_stb_i       (wb_stb[BAh]),
      .wb_we_i        (wb_we[BAh]),
      .wb_adr_i       (wb_adr[BAh]),
      .wb_dat_i       (wb_dat_m2s[BAh]),
      .wb_sel_i       (wb_sel[BAh]),
      .wb_dat_o       (wb_dat_s2m[BAh]),
      .wb_ack_o       (wb_ack[BAh]),
      .wb_err_o       (wb_err[BAh]),
      .wb_stall_o     (wb_stall[BAh]),
      .irq_o          (irq[BAh]),
      .lnk_tx_valid_o (a_tx_valid[0]),
      .lnk_tx_ready_i (a_tx_ready[0]),
      .lnk_tx_data_o  (a_tx_data[0]),
      .lnk_tx_last_o  (a_tx_last[0]),
      .lnk_tx_done_i  (a_tx_done[0]),
      .lnk_tx_status_i(l_tx_status[0]),
      .lnk_rx_valid_i (a_rx_valid[0]),
      .lnk_rx_ready_o (a_rx_ready[0]),
      .lnk_rx_data_i  (l_rx_data[0]),
      .lnk_rx_last_i  (l_rx_last[0]),
      .key_valid_i    (kg_key_valid),
      .key_i          (kg_key),
      .key_ack_o      (kg_key_ack),
      .rng_valid_i    (ah_rng_valid),
      .rng_ready_o    (ah_rng_ready),
      .rng_data_i     (ah_rng_data),
      .alarm_i        (hm_alarm),
      .selftest_fail_i(ah_st_fail),
      .provision_en_i (provision_en),
      .id_h_i         (id_h),
      .sk_valid_o     (ah_sk_valid),
      .sk_o           (ah_sk),
      .sk_ack_i       (1'b0)
  );

  puf_link #(
      .MAX_PAYLOAD(64),
      .ROLE       (0)
  ) u_lh (
      .clk_i          (clk_h),
      .rst_ni         (rst_h_n),
      .wb_cyc_i       (wb_cyc[BLh]),
      .wb_stb_i       (wb_stb[BLh]),
      .wb_we_i        (wb_we[BLh]),
      .wb_adr_i       (wb_adr[BLh]),
      .wb_dat_i       (wb_dat_m2s[BLh]),
      .wb_sel_i       (wb_sel[BLh]),
      .wb_dat_o       (wb_dat_s2m[BLh]),
      .wb_ack_o       (wb_ack[BLh]),
      .wb_err_o       (wb_err[BLh]),
      .wb_stall_o     (wb_stall[BLh]),
      .irq_o          (irq[BLh]),
      .link_tx_o      (link_tx[0]),
      .link_oe_o      (link_oe[0]),
      .link_rx_i      (line),
      .cli_tx_valid_i (l_tx_valid[0]),
      .cli_tx_ready_o (l_tx_ready[0]),
      .cli_tx_data_i  (l_tx_data[0]),
      .cli_tx_last_i  (l_tx_last[0]),
      .cli_tx_done_o  (l_tx_done[0]),
      .cli_tx_status_o(l_tx_status[0]),
      .cli_rx_valid_o (l_rx_valid[0]),
      .cli_rx_ready_i (l_rx_ready[0]),
      .cli_rx_data_o  (l_rx_data[0]),
      .cli_rx_last_o  (l_rx_last[0])
  );

  // ---------------------------------------------------------------------------
  // Arm
  // ---------------------------------------------------------------------------
  puf_auth #(
      .ROLE(1)
  ) u_aa (
      .clk_i          (clk_a),
      .rst_ni         (rst_a_n),
      .wb_cyc_i       (wb_cyc[BAa]),
      .wb_stb_i       (wb_stb[BAa]),
      .wb_we_i        (wb_we[BAa]),
      .wb_adr_i       (wb_adr[BAa]),
      .wb_dat_i       (wb_dat_m2s[BAa]),
      .wb_sel_i       (wb_sel[BAa]),
      .wb_dat_o       (wb_dat_s2m[BAa]),
      .wb_ack_o       (wb_ack[BAa]),
      .wb_err_o       (wb_err[BAa]),
      .wb_stall_o     (wb_stall[BAa]),
      .irq_o          (irq[BAa]),
      .lnk_tx_valid_o (a_tx_valid[1]),
      .lnk_tx_ready_i (a_tx_ready[1]),
      .lnk_tx_data_o  (a_tx_data[1]),
      .lnk_tx_last_o  (a_tx_last[1]),
      .lnk_tx_done_i  (a_tx_done[1]),
      .lnk_tx_status_i(l_tx_status[1]),
      .lnk_rx_valid_i (a_rx_valid[1]),
      .lnk_rx_ready_o (a_rx_ready[1]),
      .lnk_rx_data_i  (l_rx_data[1]),
      .lnk_rx_last_i  (l_rx_last[1]),
      .key_valid_i    (1'b0),
      .key_i          ('0),
      .key_ack_o      (aa_key_ack),
      .rng_valid_i    (aa_rng_valid),
      .rng_ready_o    (aa_rng_ready),
      .rng_data_i     (aa_rng_data),
      .alarm_i        (1'b0),
      .selftest_fail_i(1'b0),
      .provision_en_i (1'b0),
      .id_h_i         ('0),
      .sk_valid_o     (aa_sk_valid),
      .sk_o           (aa_sk),
      .sk_ack_i       (1'b0)
  );

  puf_link #(
      .MAX_PAYLOAD(64),
      .ROLE       (1)
  ) u_la (
      .clk_i          (clk_a),
      .rst_ni         (rst_a_n),
      .wb_cyc_i       (wb_cyc[BLa]),
      .wb_stb_i       (wb_stb[BLa]),
      .wb_we_i        (wb_we[BLa]),
      .wb_adr_i       (wb_adr[BLa]),
      .wb_dat_i       (wb_dat_m2s[BLa]),
      .wb_sel_i       (wb_sel[BLa]),
      .wb_dat_o       (wb_dat_s2m[BLa]),
      .wb_ack_o       (wb_ack[BLa]),
      .wb_err_o       (wb_err[BLa]),
      .wb_stall_o     (wb_stall[BLa]),
      .irq_o          (irq[BLa]),
      .link_tx_o      (link_tx[1]),
      .link_oe_o      (link_oe[1]),
      .link_rx_i      (line),
      .cli_tx_valid_i (l_tx_valid[1]),
      .cli_tx_ready_o (l_tx_ready[1]),
      .cli_tx_data_i  (l_tx_data[1]),
      .cli_tx_last_i  (l_tx_last[1]),
      .cli_tx_done_o  (l_tx_done[1]),
      .cli_tx_status_o(l_tx_status[1]),
      .cli_rx_valid_o (l_rx_valid[1]),
      .cli_rx_ready_i (l_rx_ready[1]),
      .cli_rx_data_o  (l_rx_data[1]),
      .cli_rx_last_o  (l_rx_last[1])
  );

  tb_link_line u_line (
      .a_tx_i    (link_tx[0]),
      .a_oe_i    (link_oe[0]),
      .b_tx_i    (link_tx[1]),
      .b_oe_i    (link_oe[1]),
      .bench_tx_i(1'b0),
      .bench_oe_i(1'b0),
      .line_o    (line)
  );

  // Client stream selection per side: the puf_auth, or the bench end point.
  for (genvar s = 0; s < 2; s++) begin : g_side
    assign l_tx_valid[s] = att_on[s] ? b_tx_valid[s] : a_tx_valid[s];
    assign l_tx_data[s]  = att_on[s] ? b_tx_data[s] : a_tx_data[s];
    assign l_tx_last[s]  = att_on[s] ? b_tx_last[s] : a_tx_last[s];
    assign a_tx_ready[s] = att_on[s] ? 1'b0 : l_tx_ready[s];
    assign a_tx_done[s]  = att_on[s] ? 1'b0 : l_tx_done[s];
    assign l_rx_ready[s] = att_on[s] ? b_rx_ready[s] : a_rx_ready[s];
    assign a_rx_valid[s] = att_on[s] ? 1'b0 : l_rx_valid[s];
  end

  tb_sys_att u_att_h (
      .clk_i      (clk_h),
      .rst_ni     (rst_h_n),
      .tx_valid_o (b_tx_valid[0]),
      .tx_ready_i (att_on[0] & l_tx_ready[0]),
      .tx_data_o  (b_tx_data[0]),
      .tx_last_o  (b_tx_last[0]),
      .tx_done_i  (att_on[0] & l_tx_done[0]),
      .tx_status_i(l_tx_status[0]),
      .rx_valid_i (att_on[0] & l_rx_valid[0]),
      .rx_ready_o (b_rx_ready[0]),
      .rx_data_i  (l_rx_data[0]),
      .rx_last_i  (l_rx_last[0])
  );

  tb_sys_att u_att_a (
      .clk_i      (clk_a),
      .rst_ni     (rst_a_n),
      .tx_valid_o (b_tx_valid[1]),
      .tx_ready_i (att_on[1] & l_tx_ready[1]),
      .tx_data_o  (b_tx_data[1]),
      .tx_last_o  (b_tx_last[1]),
      .tx_done_i  (att_on[1] & l_tx_done[1]),
      .tx_status_i(l_tx_status[1]),
      .rx_valid_i (att_on[1] & l_rx_valid[1]),
      .rx_ready_o (b_rx_ready[1]),
      .rx_data_i  (l_rx_data[1]),
      .rx_last_i  (l_rx_last[1])
  );

  // Messages on each link's client streams: [0] head, [1] arm.
  tb_sys_mon u_mon_tx_h (
      .clk_i(clk_h),
      .rst_ni(rst_h_n),
      .valid_i(l_tx_valid[0]),
      .ready_i(l_tx_ready[0]),
      .data_i(l_tx_data[0]),
      .last_i(l_tx_last[0]),
      .done_i(l_tx_done[0]),
      .status_i(l_tx_status[0])
  );
  tb_sys_mon u_mon_rx_h (
      .clk_i(clk_h),
      .rst_ni(rst_h_n),
      .valid_i(l_rx_valid[0]),
      .ready_i(l_rx_ready[0]),
      .data_i(l_rx_data[0]),
      .last_i(l_rx_last[0]),
      .done_i(1'b0),
      .status_i(4'h0)
  );
  tb_sys_mon u_mon_tx_a (
      .clk_i(clk_a),
      .rst_ni(rst_a_n),
      .valid_i(l_tx_valid[1]),
      .ready_i(l_tx_ready[1]),
      .data_i(l_tx_data[1]),
      .last_i(l_tx_last[1]),
      .done_i(l_tx_done[1]),
      .status_i(l_tx_status[1])
  );
  tb_sys_mon u_mon_rx_a (
      .clk_i(clk_a),
      .rst_ni(rst_a_n),
      .valid_i(l_rx_valid[1]),
      .ready_i(l_rx_ready[1]),
      .data_i(l_rx_data[1]),
      .last_i(l_rx_last[1]),
      .done_i(1'b0),
      .status_i(4'h0)
  );

  // ---------------------------------------------------------------------------
  // Wishbone masters, one per slave, each served by one process
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NBus; b++) begin : g_bus
    logic   bclk;
    logic   brst_n;
    longint bcycle;
    assign bclk   = (b >= BAa) ? clk_a : clk_h;
    assign brst_n = (b >= BAa) ? rst_a_n : rst_h_n;
    assign bcycle = (b >= BAa) ? cycle_a : cycle_h;
    tb_wb_master u_wb (
        .clk_i     (bclk),
        .rst_ni    (brst_n),
        .cycle_i   (bcycle),
        .wb_cyc_o  (wb_cyc[b]),
        .wb_stb_o  (wb_stb[b]),
        .wb_we_o   (wb_we[b]),
        .wb_adr_o  (wb_adr[b]),
        .wb_dat_o  (wb_dat_m2s[b]),
        .wb_sel_o  (wb_sel[b]),
        .wb_dat_i  (wb_dat_s2m[b]),
        .wb_ack_i  (wb_ack[b]),
        .wb_err_i  (wb_err[b]),
        .wb_stall_i(wb_stall[b])
    );
  end

  wb_req_t bus_req_q[NBus][$];
  wb_rsp_t bus_rsp[NBus][int];
  int bus_issued[NBus];
  int bus_completed[NBus];

  for (genvar b = 0; b < NBus; b++) begin : g_server
    initial begin
      bus_issued[b] = 0;
      bus_completed[b] = 0;
      forever begin
        wb_req_t reqs[$];
        wb_rsp_t rsps[$];
        wait (bus_req_q[b].size() != 0);
        reqs.delete();
        reqs.push_back(bus_req_q[b].pop_front());
        g_bus[b].u_wb.burst(reqs, rsps);
        bus_rsp[b][bus_completed[b]] = rsps[0];
        bus_completed[b]++;
      end
    end
  end

  task automatic bus(input int which, input bit we, input bit [11:0] adr, input bit [31:0] data,
                     output wb_rsp_t rsp);
    int ticket = bus_issued[which];
    bus_issued[which]++;
    bus_req_q[which].push_back('{we: we, adr: adr, data: data, sel: 4'hF});
    wait (bus_completed[which] > ticket);
    rsp = bus_rsp[which][ticket];
    bus_rsp[which].delete(ticket);
  endtask

  task automatic wr(input int which, input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    bus(which, 1'b1, adr, data, rsp);
    if (rsp.err) fail($sformatf("bus %0d: write %h to %h answered ERR", which, data, adr));
  endtask

  task automatic wr_err(input int which, input bit [11:0] adr, input bit [31:0] data,
                        output bit err);
    wb_rsp_t rsp;
    bus(which, 1'b1, adr, data, rsp);
    err = rsp.err;
  endtask

  task automatic rd(input int which, input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    bus(which, 1'b0, adr, 32'h0, rsp);
    if (rsp.err) fail($sformatf("bus %0d: read of %h answered ERR", which, adr));
    data = rsp.data;
  endtask

  // ---------------------------------------------------------------------------
  // Random streams of the two puf_auth instances (valid in every cycle), with
  // a log of every word taken.
  // ---------------------------------------------------------------------------
  longint unsigned stim_rng = 64'd1;
  longint unsigned ah_rng_state = 64'd3;
  longint unsigned aa_rng_state = 64'd5;
  bit [31:0] ah_rng_log[$];
  bit [31:0] aa_rng_log[$];

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  always @(posedge clk_h) begin
    if (ah_rng_valid && ah_rng_ready === 1'b1 && rst_h_n) ah_rng_log.push_back(ah_rng_data);
    ah_rng_valid <= 1'b1;
    if (!ah_rng_valid || ah_rng_ready === 1'b1) ah_rng_data <= 32'(splitmix_next(ah_rng_state));
  end

  always @(posedge clk_a) begin
    if (aa_rng_valid && aa_rng_ready === 1'b1 && rst_a_n) aa_rng_log.push_back(aa_rng_data);
    aa_rng_valid <= 1'b1;
    if (!aa_rng_valid || aa_rng_ready === 1'b1) aa_rng_data <= 32'(splitmix_next(aa_rng_state));
  end

  // ---------------------------------------------------------------------------
  // Monitors: response words against the controller model, released keys,
  // session keys, the key port hand-over.
  // ---------------------------------------------------------------------------
  chandle ctrl_model = null;
  chandle kg_model = null;
  chandle st_h = null;
  bit check_words = 1'b1;
  int unsigned words_taken = 0;
  int unsigned model_words = 0;

  always @(posedge clk_h) begin
    if (rst_h_n && resp_valid === 1'b1 && resp_ready === 1'b1) begin
      if (check_words) begin
        if (ctrl_model == null || words_taken >= model_words) begin
          fail($sformatf(
               "response word %0d beyond the controller model's %0d", words_taken, model_words));
        end else if (resp_data !== 32'(pm_dpi_word(
                ctrl_model, int'(words_taken)
            )) || int'(resp_last) != pm_dpi_word_last(
                ctrl_model, int'(words_taken)
            )) begin
          fail($sformatf(
               "response word %0d %h, controller model %h",
               words_taken,
               resp_data,
               32'(pm_dpi_word(
                   ctrl_model, int'(words_taken)
               ))
               ));
        end
      end
      words_taken++;
    end
  end

  int unsigned kg_releases = 0;
  bit [255:0] kg_released = '0;
  realtime kg_release_ns = 0.0;
  int unsigned key_takes = 0;
  int unsigned key_takes_mark = 0;  // key_takes at the last command's start
  realtime key_take_ns = 0.0;
  bit kg_valid_q = 1'b0;
  int unsigned sk_loads[2] = '{0, 0};
  bit [255:0] sk_value[2];
  realtime sk_ns[2];
  bit sk_valid_q[2] = '{1'b0, 1'b0};

  always @(negedge clk_h) begin
    if (rst_h_n === 1'b1) begin
      if (kg_key_valid === 1'b1 && !kg_valid_q) begin
        kg_releases++;
        kg_released   = kg_key;
        kg_release_ns = $realtime;
      end
      if (kg_key_ack === 1'b1) begin
        key_takes++;
        key_take_ns = $realtime;
      end
      if (ah_sk_valid === 1'b1 && !sk_valid_q[0]) begin
        sk_loads[0]++;
        sk_value[0] = ah_sk;
        sk_ns[0] = $realtime;
      end
      if (ah_sk_valid !== 1'b1 && ah_sk !== '0) fail("head sk_o not 0 while sk_valid_o is low");
    end
    kg_valid_q = kg_key_valid === 1'b1;
    sk_valid_q[0] = ah_sk_valid === 1'b1;
  end

  always @(negedge clk_a) begin
    if (rst_a_n === 1'b1) begin
      if (aa_sk_valid === 1'b1 && !sk_valid_q[1]) begin
        sk_loads[1]++;
        sk_value[1] = aa_sk;
        sk_ns[1] = $realtime;
      end
      if (aa_sk_valid !== 1'b1 && aa_sk !== '0) fail("arm sk_o not 0 while sk_valid_o is low");
    end
    sk_valid_q[1] = aa_sk_valid === 1'b1;
  end

  // ---------------------------------------------------------------------------
  // The head's chip, program and stored data
  // ---------------------------------------------------------------------------
  longint chip_seed = 1;
  st_fault_cfg_t fault;
  int unsigned vote_mode = 4;
  int unsigned vote_early = 0;
  int unsigned vote_count = 203;
  bit [31:0] prog[$];
  bit [127:0] chal;
  bit [127:0] poly;
  bit [23:0] key_id;
  bit [31:0] nvm_helper[$];  // the head's non-volatile helper data
  bit [255:0] model_key = '0;  // the key of the chip's enrollment (key generator model)
  bit [255:0] arm_db[bit [63:0]];  // the arm's enrolled database
  longint boot_release_edge = 0;
  realtime t_reset_release_ns = 0.0;
  realtime t_st_end_ns = 0.0;
  realtime t_recon_start_ns = 0.0;
  realtime t_key_loaded_ns = 0.0;

  // POLY, SEED, DSEL 12, VOTE, STAGE1, STAGE2 of 256 x REP_LEN bits and one
  // PUSH per FIFO depth of words, HALT: exactly the key generator's
  // RESP_WORDS, the last carrying last.
  function automatic void make_prog();
    prog = '{
        enc_poly(),
        enc_seed(),
        enc_dsel(12),
        enc_vote(vote_mode, vote_early != 0, vote_count),
        enc_stage1(),
        enc_stage2(32 * FifoDepth),
        enc_push()
    };
    if (RespWords / FifoDepth > 1) prog.push_back(enc_loop(5, RespWords / FifoDepth - 1));
    prog.push_back(enc_halt());
  endfunction

  // A new head: chip, identity, challenge and key id.
  function automatic void new_chip();
    chip_seed = longint'(rand64());
    id_h = rand64();
    key_id = 24'(rand64());
    do chal = {rand64(), rand64()} & ((128'(1) << N_STAGES) - 1); while (chal == '0);
    poly = test_poly(int'(N_STAGES));
    fault = st_fault_none();
    r1_stuck = 1'b0;
  endfunction

  // The self-test's expected verdict of the strap run with the macro's
  // current chip, noise stream and faults.
  task automatic st_model_configure(input longint noise_seed);
    u_macro.fault = fault;
    u_macro.configure(chip_seed, noise_seed, SigmaNoise, rand64());
    st_dpi_model_macro(st_h, chip_seed, noise_seed, SigmaNoise, fault.dead_stage, fault.dead_value,
                       int'(fault.swap_r23), fault.stuck_r2, fault.stuck_r3, fault.stuck_dsel,
                       fault.offset_r1, fault.offset_all);
  endtask

  // Checks the strap run that just ended against the self-test model.
  task automatic st_check(input string what, output bit passed);
    bit [31:0] value;
    st_dpi_clear_latency(st_h, int'(EVAL_CYCLES) + 1);
    for (int j = 0; j < u_macro.latency_q.size(); j++) begin
      st_dpi_set_latency(st_h, j, u_macro.latency_q[j]);
    end
    st_dpi_set_events(st_h, 2, -1, -1, 0, 0, 0);
    st_dpi_run(st_h);
    if (int'(st_pass) != st_dpi_result(
            st_h, RES_PASS
        ) || int'(st_fail) != st_dpi_result(
            st_h, RES_FAIL
        )) begin
      fail($sformatf(
           "%s: self-test pass %b fail %b, model %0d %0d",
           what,
           st_pass,
           st_fail,
           st_dpi_result(
               st_h, RES_PASS
           ),
           st_dpi_result(
               st_h, RES_FAIL
           )
           ));
    end
    rd(BSt, ST_STATUS, value);
    if (value !== 32'(st_dpi_reg(st_h, int'(ST_STATUS)))) begin
      fail($sformatf(
           "%s: self-test STATUS %h, model %h", what, value, st_dpi_reg(st_h, int'(ST_STATUS))));
    end
    rd(BSt, ST_EVAL_COUNT, value);
    if (value !== 32'(st_dpi_result(st_h, RES_EVAL_COUNT))) begin
      fail($sformatf(
           "%s: self-test EVAL_COUNT %0d, model %0d",
           what,
           value,
           st_dpi_result(
               st_h, RES_EVAL_COUNT
           )
           ));
    end
    passed = st_pass;
    $display("%s: self-test %s, %0d evaluations, cause %h", what, st_pass ? "passed" : "failed",
             value, st_dpi_result(st_h, RES_CAUSE));
  endtask

  // Writes a self-test configuration register and the model's copy.
  task automatic s_cfg(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    bus(BSt, 1'b1, adr, data, rsp);
    if (int'(rsp.err) != st_dpi_cfg_write(st_h, int'(adr), int'(data))) begin
      fail($sformatf("self-test write %h to %h: ERR %0d differs from the model", data, adr, rsp.err
           ));
    end
  endtask

  // The small configuration of a host-started run (selftest specification,
  // section 11.2): K = 16 per test (LOG2_K 4), bias within [2, 14], no
  // impossible triple, both unreliable counts within [1, 16] and no margin,
  // STAGE over stages 46 .. 63 with FLOOR 0 (16 pairs per stage judge no
  // stage): about 2,200 evaluations instead of 135,200.
  task automatic st_small();
    s_cfg(ST_TEST_EN, 32'h1F);
    s_cfg(ST_BIAS_CFG, 32'd4);
    s_cfg(ST_BIAS_LIMIT, 32'd2 | (32'd14 << 16));
    s_cfg(ST_CONS_CFG, 32'd4);
    s_cfg(ST_DELAY_CFG, 32'd4);
    s_cfg(ST_DELAY_LIMIT, 32'd1 | (32'd16 << 16));
    s_cfg(ST_STAGE_CFG, 32'd4 | (32'd46 << 8));
  endtask

  // The STAGE test alone with 256 pairs per stage (LOG2_K 8) over stages
  // 46 .. 63 with FLOOR 1: a dead stage has no flip; 32,768 evaluations.
  task automatic st_stage();
    s_cfg(ST_TEST_EN, 32'h10);
    s_cfg(ST_STAGE_CFG, 32'd8 | (32'd46 << 8) | (32'd1 << 16));
  endtask

  // Power cycle of the head: reset with the macro's noise stream restarted,
  // the processor's set-up of every block, the self-test (the strap's reset
  // configuration, or a host-started small run); returns at its end.
  task automatic head_power_up_b(input string what, output bit st_passed);
    wb_rsp_t rsp;
    longint  noise_seed = longint'(rand64());
    rst_h_n   = 1'b0;
    att_on[0] = 1'b0;
    st_auto   = use_strap;
    st_model_configure(noise_seed);
    u_kg_rng.flush();
    repeat (4) @(posedge clk_h);
    rst_h_n <= 1'b1;
    @(posedge clk_h);
    t_reset_release_ns = $realtime;
    st_dpi_cfg_reset(st_h);
    if (use_strap) begin
      head_setup();
    end else begin
      if (st_stage_only) st_stage();
      else st_small();
      t_reset_release_ns = $realtime;
      bus(BSt, 1'b1, ST_CTRL, 32'h1, rsp);
      if (rsp.err) fail("self-test START answered ERR");
      wait (st_busy === 1'b1);
      head_setup();
    end
    wait (st_busy === 1'b0);
    t_st_end_ns = $realtime;
    repeat (2) @(posedge clk_h);
    st_check(what, st_passed);
  endtask

  // The head processor's set-up after reset: controller program (locked),
  // health monitor, key generator, link and puf_auth.
  task automatic head_setup();
    bit [31:0] value;
    bit err;
    make_prog();
    foreach (prog[i]) wr(BCtrl, C_PROG + 12'(4 * i), prog[i]);
    for (int w = 0; w < ChalWords; w++) begin
      wr(BCtrl, C_POLY + 12'(4 * w), poly[32*w+:32]);
      wr(BCtrl, C_CHALLENGE + 12'(4 * w), chal[32*w+:32]);
    end
    wr(BCtrl, C_ROUTE, 32'h1);
    wr(BCtrl, C_IRQ_ENABLE, 32'h3);
    wr(BCtrl, C_CTRL, 32'h4);
    rd(BCtrl, C_STATUS, value);
    if (!value[1]) fail("controller STATUS.LOCKED not set after LOCK");
    wr_err(BCtrl, C_PROG, prog[0], err);
    if (!err) fail("a PROG write after LOCK was not refused");
    // Health monitor: the reset cutoff 21, W = 512 with limits 7 standard
    // deviations out, K = 3, every screen window accepted.
    wr(BHm, 12'(tb_health_pkg::H_REP_CUTOFF), 32'd21);
    wr(BHm, 12'(tb_health_pkg::H_PROP_CFG), 32'd9);
    wr(BHm, 12'(tb_health_pkg::H_PROP_LOW), 32'd176);
    wr(BHm, 12'(tb_health_pkg::H_PROP_HIGH), 32'd336);
    wr(BHm, 12'(tb_health_pkg::H_STUCK_CFG), 32'd3);
    wr(BHm, 12'(tb_health_pkg::H_IRQ_ENABLE), 32'hF);
    wr(BHm, 12'(tb_health_pkg::H_CTRL), 32'h10F);
    wr(BKg, K_IRQ_ENABLE, 32'h3);
    wr(BKg, K_KEY_ID, 32'(key_id));
    wr(BLh, LK_BIT_CYCLES, bit_cycles);
    wr(BLh, LK_CTRL, LK_EN_ROUTE_OD);
    wr(BAh, AU_MSG_TIMEOUT, MsgTimeout);
    wr(BAh, AU_CONFIG, 32'h1);
  endtask

  // Predicts the controller run of the chip under a noise stream.
  task automatic predict(input longint noise_seed);
    if (ctrl_model != null) pm_dpi_free(ctrl_model);
    ctrl_model = pm_dpi_run_new(
        int'(N_STAGES),
        int'(MAX_VOTES),
        int'(FifoDepth),
        int'(ProgDepth),
        chip_seed,
        noise_seed,
        SigmaNoise
    );
    foreach (prog[i]) pm_dpi_set_prog(ctrl_model, i, int'(prog[i]));
    for (int w = 0; w < ChalWords; w++) begin
      pm_dpi_set_chal(ctrl_model, w, int'(chal[32*w+:32]));
      pm_dpi_set_poly(ctrl_model, w, int'(poly[32*w+:32]));
    end
    pm_dpi_run(ctrl_model);
    if (pm_dpi_err(ctrl_model) != 0)
      fail($sformatf("controller model error %0d", pm_dpi_err(ctrl_model)));
    model_words = pm_dpi_num_words(ctrl_model);
    if (model_words != RespWords) fail($sformatf("controller model gives %0d words", model_words));
  endtask

  // One key generator command fed by one controller run (cmd 0 enroll, 1
  // reconstruct), against the key generator model applied to the predicted
  // words. Returns the error code; a released key must equal the model's.
  int kg_last_err = 0;
  bit [255:0] kg_last_key = '0;
  bit kg_last_valid = 1'b0;

  task automatic key_command_b(input int cmd, input string what);
    bit [31:0] value;
    bit [255:0] mkey;
    int model_err;
    int unsigned releases_before = kg_releases;
    longint noise_seed = longint'(rand64());
    longint limit;
    bit stuck_run = r1_stuck;
    predict(noise_seed);
    kg_dpi_free(kg_model);
    kg_model = kg_dpi_new(int'(REP_LEN));
    kg_dpi_set_key_id(kg_model, int'(key_id));
    if (cmd == 1) begin
      foreach (nvm_helper[i]) begin
        wr(BKg, K_HELPER + 12'(4 * i), nvm_helper[i]);
        kg_dpi_write_helper(kg_model, i, int'(nvm_helper[i]));
      end
    end
    for (int j = 0; j < RespWords; j++) kg_dpi_push_resp(kg_model, pm_dpi_word(ctrl_model, j));
    u_kg_rng.flush();
    if (cmd == 0) begin
      repeat (6) begin
        bit [31:0] word = 32'(rand64());
        kg_dpi_push_rng(kg_model, int'(word));
        u_kg_rng.push(word, 1'b1);
      end
    end
    model_err = kg_dpi_run(kg_model, cmd);
    if (stuck_run) model_err = KG_ERR_HEALTH;
    // The macro's noise stream restarts with the model's seed (the chip
    // stays); a stuck r1 changes the feedback, so no word is compared then.
    check_words = !stuck_run;
    u_macro.configure(chip_seed, noise_seed, SigmaNoise, rand64());
    words_taken = 0;
    key_takes_mark = key_takes;
    t_recon_start_ns = $realtime;
    wr(BKg, K_CTRL, cmd == 0 ? 32'h1 : 32'h2);
    wr(BCtrl, C_CTRL, 32'h1);
    limit = cycle_h + 12 * longint'(pm_dpi_num_evals(ctrl_model)) + 400_000;
    while (!(irq[BKg] === 1'b1 && irq[BCtrl] === 1'b1)) begin
      @(posedge clk_h);
      if (cycle_h > limit) begin
        fail($sformatf("%s: no end by cycle %0d (%0d words taken)", what, limit, words_taken));
        return;
      end
    end
    repeat (4) @(posedge clk_h);
    rd(BKg, K_STATUS, value);
    kg_last_err = int'(value[7:4]);
    if (kg_last_err != model_err) begin
      fail($sformatf("%s: key generator ERR_CODE %0d, model %0d", what, kg_last_err, model_err));
    end
    wr(BKg, K_IRQ_STATUS, 32'h3);
    rd(BCtrl, C_STATUS, value);
    if (!stuck_run && (value[0] || value[7:4] != 0))
      fail($sformatf("%s: controller STATUS %h", what, value));
    wr(BCtrl, C_IRQ_STATUS, 32'h3);
    kg_last_valid = 1'b0;
    if (!stuck_run && kg_dpi_key_valid(kg_model) != 0) begin
      kg_dpi_key(kg_model, mkey);
      if (kg_releases != releases_before + 1) fail($sformatf("%s: no key released", what));
      else if (kg_released !== mkey)
        fail($sformatf("%s: key %h, model %h", what, kg_released, mkey));
      kg_last_key   = mkey;
      kg_last_valid = 1'b1;
    end else if (kg_releases != releases_before) begin
      fail($sformatf("%s: a key was released with error %0d", what, kg_last_err));
    end
    if (cmd == 0 && kg_last_err == 0) begin
      nvm_helper.delete();
      for (int i = 0; i < HelperWords; i++) begin
        rd(BKg, K_HELPER + 12'(4 * i), value);
        if (value !== 32'(kg_dpi_read_helper(kg_model, i))) begin
          fail($sformatf(
               "%s: HELPER[%0d] %h, model %h", what, i, value, kg_dpi_read_helper(kg_model, i)));
        end
        nvm_helper.push_back(value);
      end
    end
    $display("%s: key generator error %0d, %0d evaluations, key %s", what, kg_last_err,
             pm_dpi_num_evals(ctrl_model), kg_last_valid ? "released" : "none");
  endtask

  // The released key reaches puf_auth (key_ack_o) and its midstates load.
  task automatic expect_auth_key_b(input string what);
    bit [31:0] value;
    longint limit = cycle_h + 2000;
    while (key_takes == key_takes_mark || kg_key_valid === 1'b1) begin
      @(posedge clk_h);
      if (cycle_h > limit) begin
        fail({what, ": puf_auth did not take the released key"});
        return;
      end
    end
    repeat (140) @(posedge clk_h);
    rd(BAh, AU_STATUS, value);
    if (!value[1]) fail($sformatf("%s: puf_auth STATUS %h, KEY_LOADED expected", what, value));
    t_key_loaded_ns = $realtime;
  endtask

  // ---------------------------------------------------------------------------
  // Arm processor
  // ---------------------------------------------------------------------------
  task automatic arm_power_up();
    rst_a_n   = 1'b0;
    att_on[1] = 1'b0;
    repeat (4) @(posedge clk_a);
    rst_a_n <= 1'b1;
    @(posedge clk_a);
    wr(BLa, LK_BIT_CYCLES, bit_cycles);
    wr(BLa, LK_CTRL, LK_EN_ROUTE_OD);
    wr(BAa, AU_MSG_TIMEOUT, MsgTimeout);
  endtask

  // One session or provisioning by the arm: START (or PROVISION), the
  // database look-up at KEY_WAIT (ABORT for an unknown head), until idle.
  int arm_code = 0;
  int arm_remote = 0;
  realtime t_arm_start_ns = 0.0;
  realtime t_arm_end_ns = 0.0;

  task automatic arm_run_b(input bit provision, input string what);
    bit [31:0] value;
    bit [31:0] lo;
    bit [31:0] hi;
    longint limit = cycle_a + 4 * longint'(MsgTimeout) + 200_000;
    u_mon_tx_a.clear();
    u_mon_rx_a.clear();
    aa_rng_log.delete();
    t_arm_start_ns = $realtime;
    wr(BAa, AU_CTRL, provision ? AU_PROVISION : AU_START);
    do begin
      repeat (50) @(posedge clk_a);
      rd(BAa, AU_STATUS, value);
      if (int'(value[24:20]) == AU_STATE_KEY_WAIT) begin
        bit [63:0] head_id;
        rd(BAa, AU_ID_H_LO, lo);
        rd(BAa, AU_ID_H_HI, hi);
        head_id = {hi, lo};
        if (arm_db.exists(head_id)) begin
          for (int i = 0; i < 8; i++) wr(BAa, AU_KEY0 + 12'(4 * i), arm_db[head_id][255-32*i-:32]);
          wr(BAa, AU_CTRL, AU_KEY_DONE);
        end else begin
          $display("%s: head %h not in the database, aborted", what, head_id);
          wr(BAa, AU_CTRL, AU_ABORT_BIT);
        end
      end
      if (cycle_a > limit) begin
        fail({what, ": the arm's session did not end"});
        return;
      end
    end while (value[0]);
    t_arm_end_ns = $realtime;
    arm_code = int'(value[11:8]);
    arm_remote = int'(value[15:12]);
    wr(BAa, AU_IRQ_STATUS, 32'hF);
    $display("%s: arm code %0d remote %0d", what, arm_code, arm_remote);
  endtask

  // ---------------------------------------------------------------------------
  // Session checks against the authentication model
  // ---------------------------------------------------------------------------
  // Every message of a completed session, both session keys, from K.
  int unsigned sessions_ok = 0;
  int unsigned sessions_run = 0;
  realtime sum_total_ns = 0.0;
  realtime sum_link_ns = 0.0;

  task automatic check_session_b(input bit [255:0] k, input int unsigned sk_before[2],
                                 input string what);
    msg_t m1;
    msg_t m2;
    msg_t m3;
    msg_t m4;
    bit [127:0] r_a;
    bit [127:0] r_h;
    bit [63:0] id;
    bit [255:0] t_h;
    bit [255:0] t_a;
    bit [255:0] sk;
    realtime link_ns;
    realtime total_ns;
    if (u_mon_tx_a.msgs.size() != 2 || u_mon_rx_a.msgs.size() != 2) begin
      fail($sformatf(
           "%s: arm sent %0d and received %0d messages, 2 and 2 expected",
           what,
           u_mon_tx_a.msgs.size(),
           u_mon_rx_a.msgs.size()
           ));
      return;
    end
    m1 = u_mon_tx_a.msgs[0];
    m3 = u_mon_tx_a.msgs[1];
    m2 = u_mon_rx_a.msgs[0];
    m4 = u_mon_rx_a.msgs[1];
    if (m1.data.size() != 17 || m1.data[0] != T_CHAL) fail({what, ": M1 ", hex(m1.data)});
    if (m2.data.size() != 57 || m2.data[0] != T_RESP) fail({what, ": M2 ", hex(m2.data)});
    if (m3.data.size() != 33 || m3.data[0] != T_CONF) fail({what, ": M3 ", hex(m3.data)});
    if (m4.data.size() != 2 || m4.data[0] != T_RESULT || m4.data[1] != 0)
      fail({what, ": M4 ", hex(m4.data)});
    if (errors != 0) return;
    r_a = bytes_to_128(m1.data, 1);
    id  = bytes_to_64(m2.data, 1);
    r_h = bytes_to_128(m2.data, 9);
    if (aa_rng_log.size() < 4 || r_a !== {aa_rng_log[0], aa_rng_log[1], aa_rng_log[2],
                                          aa_rng_log[3]})
      fail($sformatf("%s: R_A %h is not the arm's four rng words", what, r_a));
    if (ah_rng_log.size() < 4 || r_h !== {ah_rng_log[0], ah_rng_log[1], ah_rng_log[2],
                                          ah_rng_log[3]})
      fail($sformatf("%s: R_H %h is not the head's four rng words", what, r_h));
    if (id !== id_h) fail($sformatf("%s: ID_H %h, head %h", what, id, id_h));
    auth_dpi_mac(D1, r_a, r_h, id, k, t_h);
    auth_dpi_mac(D2, r_h, r_a, id, k, t_a);
    auth_dpi_mac(D3, r_a, r_h, id, k, sk);
    if (bytes_to_256(m2.data, 25) !== t_h) fail($sformatf("%s: T_H differs from the model", what));
    if (bytes_to_256(m3.data, 1) !== t_a) fail($sformatf("%s: T_A differs from the model", what));
    if (sk_loads[0] != sk_before[0] + 1 || sk_loads[1] != sk_before[1] + 1) begin
      fail($sformatf(
           "%s: session keys loaded %0d (head) and %0d (arm) times",
           what,
           sk_loads[0] - sk_before[0],
           sk_loads[1] - sk_before[1]
           ));
    end else begin
      if (sk_value[0] !== sk) fail($sformatf("%s: head SK %h, model %h", what, sk_value[0], sk));
      if (sk_value[1] !== sk) fail($sformatf("%s: arm SK %h, model %h", what, sk_value[1], sk));
    end
    if (ah_sk_valid !== 1'b1 || aa_sk_valid !== 1'b1) fail({what, ": a session key port is empty"});
    // Time on the link: each message from its first byte taken by the
    // sender's link to its last byte delivered at the peer (the ACK of the
    // message before it, the frame, the receiver's delay), and the ACK of M4
    // that the head waits for before its MAC SK; the rest is the two
    // puf_auth blocks (rng, MACs, byte loading) and the arm processor's
    // database look-up.
    if (u_mon_rx_h.msgs.size() != 2 || u_mon_tx_h.msgs.size() != 2 ||
        u_mon_tx_h.done_ns.size() != 2) begin
      fail($sformatf(
           "%s: head monitors %0d %0d %0d",
           what,
           u_mon_rx_h.msgs.size(),
           u_mon_tx_h.msgs.size(),
           u_mon_tx_h.done_ns.size()
           ));
      return;
    end
    link_ns = 0.0;
    for (int i = 0; i < 2; i++) begin
      link_ns += u_mon_rx_h.msgs[i].last_ns - u_mon_tx_a.msgs[i].first_ns;
      link_ns += u_mon_rx_a.msgs[i].last_ns - u_mon_tx_h.msgs[i].first_ns;
    end
    link_ns += u_mon_tx_h.done_ns[1] - u_mon_rx_a.msgs[1].last_ns;
    total_ns = (sk_ns[0] > sk_ns[1] ? sk_ns[0] : sk_ns[1]) - m1.first_ns;
    sum_total_ns += total_ns;
    sum_link_ns += link_ns;
    $display("%s: session keys equal the model's; M1 to both keys %0.1f us (link %0.1f us)", what,
             total_ns / 1000.0, link_ns / 1000.0);
  endtask

  // ---------------------------------------------------------------------------
  // Servers: each heavy task is built once, in its server process (the
  // simulator inlines a task at every call site); callers post a request.
  // ---------------------------------------------------------------------------
  typedef enum int {
    H_POWER_UP,
    H_KEY_CMD,
    H_FIELD_BOOT,
    H_AUTH_KEY
  } hcmd_e;
  hcmd_e h_cmd;
  string h_what;
  int h_arg;
  bit h_out;
  int h_req = 0;
  int h_ack = 0;
  bit a_prov;
  string a_what;
  int a_req = 0;
  int a_ack = 0;
  bit [255:0] c_key;
  int unsigned c_prev[2];
  string c_what;
  int c_req = 0;
  int c_ack = 0;

  initial begin : head_server
    forever begin
      wait (h_req != h_ack);
      case (h_cmd)
        H_POWER_UP: head_power_up_b(h_what, h_out);
        H_KEY_CMD: key_command_b(h_arg, h_what);
        H_FIELD_BOOT: field_boot_b(h_what, h_out);
        default: expect_auth_key_b(h_what);
      endcase
      h_ack++;
    end
  end

  initial begin : arm_server
    forever begin
      wait (a_req != a_ack);
      arm_run_b(a_prov, a_what);
      a_ack++;
    end
  end

  initial begin : check_server
    forever begin
      wait (c_req != c_ack);
      check_session_b(c_key, c_prev, c_what);
      c_ack++;
    end
  end

  task automatic head_call(input hcmd_e cmd, input string what, input int arg, output bit out);
    h_cmd  = cmd;
    h_what = what;
    h_arg  = arg;
    h_req++;
    wait (h_ack == h_req);
    out = h_out;
  endtask

  task automatic head_power_up(input string what, output bit st_passed);
    head_call(H_POWER_UP, what, 0, st_passed);
  endtask

  task automatic key_command(input int cmd, input string what);
    bit unused;
    head_call(H_KEY_CMD, what, cmd, unused);
  endtask

  task automatic field_boot(input string what, output bit ready);
    head_call(H_FIELD_BOOT, what, 0, ready);
  endtask

  task automatic expect_auth_key(input string what);
    bit unused;
    head_call(H_AUTH_KEY, what, 0, unused);
  endtask

  task automatic arm_run(input bit provision, input string what);
    a_prov = provision;
    a_what = what;
    a_req++;
    wait (a_ack == a_req);
  endtask

  task automatic check_session(input bit [255:0] k, input int unsigned sk_prev[2],
                               input string what);
    c_key  = k;
    c_prev = sk_prev;
    c_what = what;
    c_req++;
    wait (c_ack == c_req);
  endtask

  // ---------------------------------------------------------------------------
  // Stories
  // ---------------------------------------------------------------------------

  function automatic void set_rate(input int unsigned cycles);
    bit_cycles = cycles;
    MsgTimeout = 1000 * cycles;
  endfunction

  // Factory: strap self-test, program loaded and locked, enrollment,
  // PROVISION of ID_H and K into the arm's database.
  task automatic factory(input string what);
    bit passed;
    bit [31:0] value;
    bit [255:0] prov_k;
    bit [31:0] lo;
    bit [31:0] hi;
    provision_en = 1'b1;
    set_rate(factory_bit_cycles);
    arm_power_up();
    head_power_up({what, " boot"}, passed);
    if (!passed) fail({what, ": the healthy chip failed its self-test"});
    key_command(0, {what, " enrollment"});
    if (kg_last_err != 0) begin
      fail($sformatf("%s: enrollment error %0d", what, kg_last_err));
      return;
    end
    model_key = kg_last_key;
    expect_auth_key(what);
    u_mon_tx_h.clear();
    u_mon_rx_h.clear();
    ah_rng_log.delete();
    arm_run(1'b1, {what, " provisioning"});
    if (arm_code != AU_OK) fail($sformatf("%s: PROVISION ended with code %0d", what, arm_code));
    rd(BAa, AU_ID_H_LO, lo);
    rd(BAa, AU_ID_H_HI, hi);
    for (int i = 0; i < 8; i++) begin
      rd(BAa, AU_PROV_K0 + 12'(4 * i), value);
      prov_k[255-32*i-:32] = value;
    end
    if ({hi, lo} !== id_h)
      fail($sformatf("%s: provisioned ID_H %h, head %h", what, {hi, lo}, id_h));
    if (prov_k !== model_key)
      fail($sformatf("%s: provisioned K %h, model %h", what, prov_k, model_key));
    rd(BAa, AU_PROV_K0, value);
    if (value !== 32'h0) fail({what, ": PROV_K not cleared by the read of PROV_K[7]"});
    arm_db[{hi, lo}] = prov_k;
    // The head ends at its P2's done strobe (the arm's ACK).
    wait_head_idle(what);
    rd(BAh, AU_PROV_COUNT, value);
    if (value !== 32'h1) fail($sformatf("%s: head PROV_COUNT %0d", what, value));
    // The unprovisioned fuse is blown. The field arm is another unit than
    // the factory station, with the database: it comes up with a fresh link
    // (the link's receiver would otherwise take the head's first message
    // after its power cycle, SEQ 0 and SYNC 1 like P2, for a duplicate of
    // P2: link specification, section 8.2).
    provision_en = 1'b0;
    set_rate(field_bit_cycles);
    arm_power_up();
    $display("%s: chip %h ID_H %h enrolled and provisioned", what, chip_seed, id_h);
  endtask

  // Field: power cycle, self-test, reconstruction under a fresh noise
  // stream, mutual authentication. ok: both session keys equal the model's.
  task automatic field_session(input string what, output bit ok);
    bit passed;
    int unsigned sk_prev[2];
    realtime boot_ns;
    ok = 1'b0;
    head_power_up({what, " boot"}, passed);
    if (!passed) begin
      fail({what, ": the healthy chip failed its self-test"});
      return;
    end
    key_command(1, {what, " reconstruction"});
    sessions_run++;
    if (kg_last_err != 0) begin
      $display("%s: reconstruction failed (error %0d, as the model predicts)", what, kg_last_err);
      return;
    end
    if (kg_last_key !== model_key) fail({what, ": reconstructed key differs from the enrolled"});
    expect_auth_key(what);
    u_mon_tx_h.clear();
    u_mon_rx_h.clear();
    ah_rng_log.delete();
    sk_prev = sk_loads;
    arm_run(1'b0, {what, " session"});
    if (arm_code != AU_OK) begin
      fail($sformatf("%s: session ended with code %0d remote %0d", what, arm_code, arm_remote));
      return;
    end
    wait_head_idle("session end");
    check_session(model_key, sk_prev, what);
    ok = errors == 0;
    if (ok) sessions_ok++;
    boot_ns = t_recon_start_ns - t_reset_release_ns;
    $display("MEASURE system_boot_us %s self-test %0.1f, reconstruction to K loaded %0.1f", what,
             (t_st_end_ns - t_reset_release_ns) / 1000.0,
             (t_key_loaded_ns - t_recon_start_ns) / 1000.0);
  endtask

  task automatic test_factory();
    new_chip();
    factory("factory");
  endtask

  task automatic test_field(input int unsigned chips, input int unsigned sessions);
    bit ok;
    realtime st_sum = 0.0;
    realtime rc_sum = 0.0;
    int unsigned boots = 0;
    for (int c = 0; c < chips; c++) begin
      new_chip();
      factory($sformatf("chip %0d factory", c));
      for (int s = 0; s < sessions; s++) begin
        field_session($sformatf("chip %0d field %0d", c, s), ok);
        st_sum += t_st_end_ns - t_reset_release_ns;
        if (kg_last_err == 0) begin
          rc_sum += t_key_loaded_ns - t_recon_start_ns;
          boots++;
        end
      end
    end
    $display("MEASURE system_auth_success %0d of %0d sessions (%0d chips, %0d noise streams each)",
             sessions_ok, sessions_run, chips, sessions);
    if (sessions_ok != 0) begin
      $display(
          "MEASURE system_time_us at 1 Mbit/s, mean: self-test %0.1f, reconstruction to K loaded %0.1f, M1 to both session keys %0.1f = link %0.1f + authentication not overlapped with it %0.1f",
          st_sum / 1000.0 / real'(chips * sessions), rc_sum / 1000.0 / real'(boots),
          sum_total_ns / 1000.0 / real'(sessions_ok), sum_link_ns / 1000.0 / real'(sessions_ok),
          (sum_total_ns - sum_link_ns) / 1000.0 / real'(sessions_ok));
    end
    if (sessions_ok != sessions_run) begin
      fail($sformatf(
           "%0d of %0d sessions without the model's session keys",
           sessions_run - sessions_ok,
           sessions_run
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fault and attack stories
  // ---------------------------------------------------------------------------

  // A field boot of the current chip up to K loaded in puf_auth.
  task automatic field_boot_b(input string what, output bit ready);
    bit passed;
    ready = 1'b0;
    head_power_up_b({what, " boot"}, passed);
    if (!passed) begin
      fail({what, ": the healthy chip failed its self-test"});
      return;
    end
    key_command_b(1, {what, " reconstruction"});
    if (kg_last_err != 0) begin
      fail($sformatf("%s: reconstruction error %0d", what, kg_last_err));
      return;
    end
    expect_auth_key_b(what);
    ready = 1'b1;
  endtask

  // The head's last session code and whether either end holds a session key.
  task automatic expect_head_end(input int code, input string what);
    bit [31:0] value;
    // The head ends at the done strobe of its last message (the peer's ACK).
    wait_head_idle(what);
    rd(BAh, AU_STATUS, value);
    if (value[0] || int'(value[11:8]) != code) begin
      fail($sformatf("%s: head STATUS %h, idle with code %0d expected", what, value, code));
    end
  endtask

  task automatic wait_head_idle(input string what);
    bit [31:0] value;
    longint limit = cycle_h + 2 * longint'(MsgTimeout);
    do begin
      repeat (100) @(posedge clk_h);
      rd(BAh, AU_STATUS, value);
      if (cycle_h > limit) begin
        fail({what, ": the head's session did not end"});
        return;
      end
    end while (value[0]);
  endtask

  task automatic expect_no_sk(input int unsigned sk_prev[2], input string what);
    if (ah_sk_valid === 1'b1 || aa_sk_valid === 1'b1 || sk_loads[0] != sk_prev[0] ||
        sk_loads[1] != sk_prev[1])
      fail({what, ": a session key was loaded"});
  endtask

  // A genuine arm session that the head must refuse with RESULT(code).
  task automatic expect_refused(input int code, input string what);
    int unsigned sk_prev[2];
    sk_prev = sk_loads;
    u_mon_tx_h.clear();
    u_mon_rx_h.clear();
    arm_run(1'b0, what);
    if (arm_code != AU_REFUSED || arm_remote != code) begin
      fail($sformatf(
           "%s: arm code %0d remote %0d, REFUSED with remote %0d expected",
           what,
           arm_code,
           arm_remote,
           code
           ));
    end
    if (u_mon_tx_h.msgs.size() != 1 || u_mon_tx_h.msgs[0].data.size() != 2 ||
        u_mon_tx_h.msgs[0].data[0] != T_RESULT || u_mon_tx_h.msgs[0].data[1] != 8'(code)) begin
      fail($sformatf("%s: the head's answer is not RESULT(%0d)", what, code));
    end
    expect_head_end(code, what);
    expect_no_sk(sk_prev, what);
  endtask

  // Bench end point on side s (0 head, 1 arm): sends msg, then waits for a
  // delivered message (none if none comes within limit cycles of its side).
  task automatic att_exchange(input int side, input bytes_t msg, input bit want_reply,
                              input longint limit, output bytes_t reply, output bit got);
    longint start;
    got = 1'b0;
    reply.delete();
    if (side == 0) begin
      u_att_h.recv_q.delete();
      if (msg.size() != 0) u_att_h.send_q.push_back(msg);
    end else begin
      u_att_a.recv_q.delete();
      if (msg.size() != 0) u_att_a.send_q.push_back(msg);
    end
    if (!want_reply) return;
    start = side == 0 ? cycle_h : cycle_a;
    forever begin
      if (side == 0) @(posedge clk_h);
      else @(posedge clk_a);
      if (side == 0 && u_att_h.recv_q.size() != 0) begin
        reply = u_att_h.recv_q.pop_front();
        got   = 1'b1;
        return;
      end
      if (side == 1 && u_att_a.recv_q.size() != 0) begin
        reply = u_att_a.recv_q.pop_front();
        got   = 1'b1;
        return;
      end
      if ((side == 0 ? cycle_h : cycle_a) - start > limit) return;
    end
  endtask

  // Story 3: another chip with the original's helper data does not
  // reconstruct, and the head refuses with NOKEY; the same chip enrolled
  // with a key of its own under the original's identity is refused by the
  // arm (MAC), and the head times out.
  task automatic test_counterfeit_head();
    bit passed;
    bit [31:0] value;
    int unsigned sk_prev[2];
    new_chip();
    factory("original factory");
    chip_seed = longint'(rand64());
    head_power_up("counterfeit boot", passed);
    if (!passed) fail("counterfeit: the healthy chip failed its self-test");
    key_command(1, "counterfeit reconstruction");
    if (kg_last_err != KG_ERR_DECODE && kg_last_err != KG_ERR_CHECK)
      fail($sformatf("counterfeit: reconstruction error %0d, DECODE or CHECK expected", kg_last_err
           ));
    repeat (200) @(posedge clk_h);
    rd(BAh, AU_STATUS, value);
    if (value[1] || key_takes != key_takes_mark) fail("counterfeit: puf_auth holds a key");
    expect_refused(AU_NOKEY, "counterfeit with the original's helper data");
    // The counterfeit's own enrollment (its own helper data and K).
    key_command(0, "counterfeit enrollment");
    if (kg_last_err != 0) fail("counterfeit: its own enrollment failed");
    if (kg_last_key === model_key) fail("counterfeit: its own key equals the original's");
    expect_auth_key("counterfeit enrollment");
    sk_prev = sk_loads;
    u_mon_tx_h.clear();
    u_mon_rx_h.clear();
    arm_run(1'b0, "counterfeit with its own key");
    if (arm_code != AU_MAC)
      fail($sformatf("counterfeit own key: arm code %0d, MAC expected", arm_code));
    // The head waits for an M3 that never comes.
    wait_head_idle("counterfeit own key");
    expect_head_end(AU_TIMEOUT_MSG, "counterfeit own key");
    expect_no_sk(sk_prev, "counterfeit own key");
  endtask

  // Story 6: r1 sticks after a passing self-test; the health alarm rises at
  // the first response word, the key generator ends with HEALTH and the
  // head refuses with ALARM.
  task automatic test_stuck();
    bit passed;
    bit [31:0] value;
    new_chip();
    factory("factory");
    head_power_up("field boot", passed);
    if (!passed) fail("the healthy chip failed its self-test");
    r1_stuck = 1'b1;
    r1_stuck_value = 1'b1;
    key_command(1, "stuck r1 reconstruction");
    if (hm_alarm !== 1'b1) fail("stuck r1: no health alarm");
    rd(BHm, 12'(tb_health_pkg::H_ALARM), value);
    if (!value[0])
      fail($sformatf("stuck r1: health ALARM %h, the repetition cause expected", value));
    if (key_takes != key_takes_mark) fail("stuck r1: puf_auth took a key");
    expect_refused(AU_ALARM, "stuck r1");
  endtask

  // Story 7: a dead stage (50, above STAGE_FIRST 46); the self-test's
  // STAGE test fails, the key generator refuses (HEALTH at its start) and the head
  // refuses with SELFTEST.
  task automatic test_stage();
    bit passed;
    bit [31:0] value;
    // The healthy chip passes this configuration (factory boot), the same
    // chip with the dead stage fails it.
    st_stage_only = 1'b1;
    new_chip();
    factory("factory");
    fault.dead_stage = 50;
    fault.dead_value = 0;
    head_power_up("stage fault boot", passed);
    rd(BSt, ST_RESULT + 12'(4 * 50), value);
    if (value[12:0] != 0) fail($sformatf("stage fault: FLIPS(50) %0d", value[12:0]));
    if (passed || st_fail !== 1'b1) fail("stage fault: the self-test did not fail");
    key_takes_mark = key_takes;
    foreach (nvm_helper[i]) wr(BKg, K_HELPER + 12'(4 * i), nvm_helper[i]);
    wr(BKg, K_CTRL, 32'h2);
    wait (irq[BKg] === 1'b1);
    rd(BKg, K_STATUS, value);
    if (int'(value[7:4]) != KG_ERR_HEALTH) begin
      fail($sformatf("stage fault: key generator STATUS %h, HEALTH expected", value));
    end
    wr(BKg, K_IRQ_STATUS, 32'h3);
    if (key_takes != key_takes_mark || kg_releases != 1)
      fail("stage fault: a key was released or taken");
    expect_refused(AU_SELFTEST, "stage fault");
  endtask

  // One session of a bench arm that knows only k_wrong: M1, M2, M3 with its
  // T_A; returns the head's answer.
  task automatic counterfeit_try(input bit [255:0] k_wrong, output bytes_t answer);
    bytes_t m1;
    bytes_t m2;
    bytes_t m3;
    bit [127:0] r_a = {rand64(), rand64()};
    bit [255:0] t_a;
    bit got;
    m1.push_back(T_CHAL);
    append_128(m1, r_a);
    att_exchange(1, m1, 1'b1, 2 * longint'(MsgTimeout), m2, got);
    answer = m2;
    if (!got || m2.size() != 57 || m2[0] != T_RESP) return;
    auth_dpi_mac(D2, bytes_to_128(m2, 9), r_a, bytes_to_64(m2, 1), k_wrong, t_a);
    m3.push_back(T_CONF);
    append_256(m3, t_a);
    att_exchange(1, m3, 1'b1, 2 * longint'(MsgTimeout), answer, got);
  endtask

  // Story 4: a counterfeit arm with a wrong K is refused (MAC) and, at the
  // third consecutive failure (FAIL_LIMIT 3), the head locks out: K
  // zeroized, every request refused with LOCKED.
  task automatic test_counterfeit_arm();
    bit ready;
    bit [31:0] value;
    bytes_t answer;
    int unsigned sk_prev[2];
    bit [255:0] k_wrong;
    new_chip();
    factory("factory");
    field_boot("field", ready);
    if (!ready) return;
    k_wrong   = model_key ^ (256'(1) << (rand64() % 256));
    sk_prev   = sk_loads;
    att_on[1] = 1'b1;
    for (int i = 0; i < 3; i++) begin
      counterfeit_try(k_wrong, answer);
      if (answer.size() != 2 || answer[0] != T_RESULT || answer[1] != 8'(AU_MAC))
        fail($sformatf("counterfeit arm %0d: answer %s, RESULT(MAC) expected", i, hex(answer)));
      wait_head_idle("counterfeit arm");
      rd(BAh, AU_STATUS, value);
      if (value[3] != (i == 2)) fail($sformatf("counterfeit arm %0d: STATUS %h", i, value));
    end
    rd(BAh, AU_LOCK_COUNT, value);
    if (value != 1) fail($sformatf("LOCK_COUNT %0d after three failures", value));
    rd(BAh, AU_LOCK_LEFT, value);
    if (value == 0 || value > 32'(auth_dpi_lock_ticks(3, 3, 256, 6)))
      fail($sformatf("LOCK_LEFT %0d, at most %0d expected", value, auth_dpi_lock_ticks(3, 3, 256, 6)
           ));
    $display("lockout: LOCK_LEFT %0d ticks (model length %0d)", value, auth_dpi_lock_ticks(
             3, 3, 256, 6));
    rd(BAh, AU_STATUS, value);
    if (value[1]) fail("K not zeroized at the lockout");
    counterfeit_try(k_wrong, answer);
    if (answer.size() != 2 || answer[1] != 8'(AU_LOCKED))
      fail($sformatf("counterfeit arm in the lockout: answer %s", hex(answer)));
    att_on[1] = 1'b0;
    expect_refused(AU_LOCKED, "genuine arm during the lockout");
    expect_no_sk(sk_prev, "counterfeit arm");
  endtask

  // Story 5: a genuine session is recorded; its M3 replayed into a new
  // session (with the recorded R_A) is refused with MAC, and its M2 replayed
  // to the arm in a new session is refused by the arm (MAC).
  task automatic test_replay();
    bit ready;
    bit got;
    bytes_t m1;
    bytes_t m2;
    bytes_t m3;
    bytes_t reply;
    bytes_t answer;
    int unsigned sk_prev[2];
    new_chip();
    factory("factory");
    field_boot("field", ready);
    if (!ready) return;
    u_mon_tx_h.clear();
    u_mon_rx_h.clear();
    ah_rng_log.delete();
    sk_prev = sk_loads;
    arm_run(1'b0, "recorded session");
    if (arm_code != AU_OK) fail("the recorded session failed");
    wait_head_idle("session end");
    check_session(model_key, sk_prev, "recorded session");
    m1 = u_mon_tx_a.msgs[0].data;
    m3 = u_mon_tx_a.msgs[1].data;
    m2 = u_mon_rx_a.msgs[0].data;
    // M3 replay: the recorded M1 again, a fresh M2, the recorded M3.
    sk_prev = sk_loads;
    att_on[1] = 1'b1;
    att_exchange(1, m1, 1'b1, 2 * longint'(MsgTimeout), reply, got);
    if (!got || reply.size() != 57 || reply[0] != T_RESP) fail("replay: no M2");
    if (hex(reply) == hex(m2))
      fail("replay: the head answered with the recorded M2 (no fresh R_H)");
    att_exchange(1, m3, 1'b1, 2 * longint'(MsgTimeout), answer, got);
    if (answer.size() != 2 || answer[1] != 8'(AU_MAC))
      fail($sformatf("replayed M3: answer %s, RESULT(MAC) expected", hex(answer)));
    att_on[1] = 1'b0;
    repeat (20) @(posedge clk_h);
    expect_head_end(AU_MAC, "replayed M3");
    if (ah_sk_valid === 1'b1 || sk_loads[0] != sk_prev[0]) fail("replayed M3: head session key");
    // M2 replay: the genuine arm's new M1 is answered with the recorded M2.
    att_on[0] = 1'b1;
    u_att_h.recv_q.delete();
    fork
      arm_run(1'b0, "replayed M2");
      begin
        longint start = cycle_h;
        wait (u_att_h.recv_q.size() != 0 || cycle_h - start > 2 * longint'(MsgTimeout));
        if (u_att_h.recv_q.size() == 0 || u_att_h.recv_q[0].size() != 17) fail("replay: no M1");
        u_att_h.send_q.push_back(m2);
      end
    join
    att_on[0] = 1'b0;
    if (arm_code != AU_MAC) fail($sformatf("replayed M2: arm code %0d, MAC expected", arm_code));
    if (aa_sk_valid === 1'b1 || sk_loads[1] != sk_prev[1]) fail("replayed M2: arm session key");
  endtask

  // Story 8: the head is reset in each phase of a field session (self-test,
  // reconstruction, M2, M3 and M4 on the wire); the arm's session ends with
  // an error and no session key, the head boots again, and one retried
  // session gives both ends the model's session key.
  task automatic reset_head_now();
    rst_h_n = 1'b0;
    repeat (3) @(posedge clk_h);
  endtask

  task automatic test_reset(input int first_phase, input int last_phase);
    bit ready;
    bit passed;
    int unsigned sk_prev[2];
    int unsigned retry_ok = 0;
    string phase_name[5] = '{"self-test", "reconstruction", "M2", "M3", "M4"};
    new_chip();
    factory("factory");
    field_boot("field", ready);
    if (!ready) return;
    for (int phase = first_phase; phase <= last_phase; phase++) begin
      string what = $sformatf("reset in %s", phase_name[phase]);
      bit arm_go = 1'b0;
      sk_prev = sk_loads;
      u_mon_tx_h.clear();
      u_mon_rx_h.clear();
      u_mon_tx_a.clear();
      u_mon_rx_a.clear();
      fork
        begin : head_side
          if (phase == 0) begin
            // Reset while the self-test runs (after the processor's set-up).
            longint noise_seed = longint'(rand64());
            rst_h_n = 1'b0;
            st_auto = 1'b0;
            st_model_configure(noise_seed);
            repeat (4) @(posedge clk_h);
            rst_h_n <= 1'b1;
            @(posedge clk_h);
            st_dpi_cfg_reset(st_h);
            st_small();
            wr(BSt, ST_CTRL, 32'h1);
            wait (st_busy === 1'b1);
            head_setup();
            arm_go = 1'b1;
            repeat (1000 + rand64() % 8000) @(posedge clk_h);
            if (st_busy !== 1'b1) fail({what, ": the self-test ended before the reset"});
            reset_head_now();
          end else if (phase == 1) begin
            // Reset while the controller feeds the reconstruction.
            head_power_up({what, " boot"}, passed);
            check_words = 1'b0;
            foreach (nvm_helper[i]) wr(BKg, K_HELPER + 12'(4 * i), nvm_helper[i]);
            wr(BKg, K_CTRL, 32'h2);
            wr(BCtrl, C_CTRL, 32'h1);
            arm_go = 1'b1;
            repeat (1000 + rand64() % 200_000) @(posedge clk_h);
            if (kg_key_valid === 1'b1 || irq[BKg] === 1'b1)
              fail({what, ": the reconstruction ended before the reset"});
            reset_head_now();
          end else begin
            // Reset while the phase's message is on the wire.
            arm_go = 1'b1;
            // The link sends the pending ACK of the message before (about
            // 55 bit periods with the turnaround) ahead of the frame: M2 is
            // 507 bit periods long, M3 315, M4 67.
            if (phase == 2) wait (u_mon_tx_h.msgs.size() >= 1);
            if (phase == 3) wait (u_mon_tx_a.msgs.size() >= 2);
            if (phase == 4) wait (u_mon_tx_h.msgs.size() >= 2);
            if (phase == 2) repeat ((64 + rand64() % 400) * bit_cycles) @(posedge clk_h);
            if (phase == 3) repeat ((64 + rand64() % 220) * bit_cycles) @(posedge clk_h);
            if (phase == 4) repeat ((64 + rand64() % 40) * bit_cycles) @(posedge clk_h);
            reset_head_now();
          end
          field_boot({what, " reboot"}, ready);
        end
        begin : arm_side
          wait (arm_go);
          arm_run(1'b0, {what, ": interrupted session"});
        end
      join
      if (arm_code == AU_OK) fail({what, ": the interrupted session completed"});
      expect_no_sk(sk_prev, what);
      // The retried session.
      u_mon_tx_h.clear();
      u_mon_rx_h.clear();
      ah_rng_log.delete();
      sk_prev = sk_loads;
      arm_run(1'b0, {what, ": retried session"});
      if (arm_code != AU_OK) begin
        fail($sformatf(
             "%s: the retried session ended with code %0d remote %0d", what, arm_code, arm_remote));
        continue;
      end
      wait_head_idle("session end");
      check_session(model_key, sk_prev, {what, ": retried session"});
      retry_ok++;
    end
    $display("MEASURE system_reset_retries %0d of %0d retried sessions succeeded", retry_ok,
             last_phase - first_phase + 1);
  endtask

  initial begin
    int unsigned seed;
    int pct;
    int unsigned chips;
    int unsigned sessions;
    int first_phase;
    int last_phase;
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "factory";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("difference_pct=%d", pct)) pct = 0;
    if (!$value$plusargs("chips=%d", chips)) chips = 2;
    if (!$value$plusargs("sessions=%d", sessions)) sessions = 2;
    if (!$value$plusargs("vote=%d", vote_mode)) vote_mode = 4;
    if (!$value$plusargs("early=%d", vote_early)) vote_early = 0;
    if (!$value$plusargs("votes=%d", vote_count)) vote_count = 203;
    if (!$value$plusargs("bit_cycles=%d", field_bit_cycles)) field_bit_cycles = 400;
    if (!$value$plusargs("factory_bit_cycles=%d", factory_bit_cycles)) factory_bit_cycles = 40;
    set_rate(field_bit_cycles);
    if (!$value$plusargs("first_phase=%d", first_phase)) first_phase = 0;
    if (!$value$plusargs("last_phase=%d", last_phase)) last_phase = 4;
    use_strap = $test$plusargs("strap");
    // The arm's clock is pct % faster (positive) or slower than the head's.
    half_a_ns = 1.25 / (1.0 + real'(pct) / 100.0);
    stim_rng = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd17;
    ah_rng_state = stim_rng ^ 64'h1111;
    aa_rng_state = stim_rng ^ 64'h2222;
    u_kg_rng.seed_state = stim_rng ^ 64'h3333;
    u_line.pullup_ns = 5.0;
    st_h = st_dpi_model_new(int'(N_STAGES), int'(EVAL_CYCLES));
    kg_model = kg_dpi_new(int'(REP_LEN));
    $display(
        "%s: arm clock %0d %% off, REP_LEN %0d, vote mode %0d V %0d early %0d, %0d cycles per bit, strap %0d",
        test_name, pct, REP_LEN, vote_mode, vote_count, vote_early, bit_cycles, use_strap);
    new_chip();
    fork
      arm_power_up();
      begin
        rst_h_n = 1'b0;
        repeat (4) @(posedge clk_h);
      end
    join
    case (test_name)
      "factory": test_factory();
      "field": test_field(chips, sessions);
      "counterfeit_head": test_counterfeit_head();
      "stuck": test_stuck();
      "stage": test_stage();
      "counterfeit_arm": test_counterfeit_arm();
      "replay": test_replay();
      "reset": test_reset(first_phase, last_phase);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk_h);
    `TB_FINISH
  end

endmodule
