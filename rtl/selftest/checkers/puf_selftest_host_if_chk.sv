// Bound checker of puf_selftest_host_if: Wishbone B4 pipelined response
// protocol, the stall of a RESULT read, registered read data, and the ERR
// cases decoded here independently (specification section 11). Simulation
// only.
module puf_selftest_host_if_chk
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 wb_cyc_i,
    input logic                 wb_stb_i,
    input logic                 wb_we_i,
    // Of the write data only the bits of START and LOG2_K are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ST_ADDR_W-1:0] wb_adr_i,
    input logic [ST_WORD_W-1:0] wb_dat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [          3:0] wb_sel_i,
    input logic [ST_WORD_W-1:0] wb_dat_o,
    input logic                 wb_ack_o,
    input logic                 wb_err_o,
    input logic                 wb_stall_o,
    input logic                 csr_host_busy_i,
    input logic                 csr_host_start_ok_i
);

  int unsigned chk_word;
  logic        chk_req;
  logic        chk_accept;
  logic        chk_result;
  logic        chk_mapped;
  logic        chk_ro;
  logic        chk_cfg;
  logic        chk_log2k;
  logic        chk_log2k_bad;
  logic        chk_start_bad;
  logic        chk_exp_err;

  // Word index of the register map (0x000 .. 0x070) and the RESULT window.
  assign chk_word = 32'(wb_adr_i[ST_ADDR_W-1:2]);
  assign chk_req = wb_cyc_i && wb_stb_i;
  assign chk_accept = chk_req && !wb_stall_o;
  assign chk_result = (chk_word >= 512) && (chk_word < 512 + N_STAGES);
  assign chk_mapped = chk_result || (chk_word <= 1) || ((chk_word >= 4) && (chk_word <= 9)) ||
      ((chk_word >= 12) && (chk_word <= 28));
  assign chk_ro = chk_result || (chk_word <= 1) || (chk_word == 5) || (chk_word == 9) ||
      (chk_word >= 24);
  assign chk_cfg = (chk_word == 8) || ((chk_word >= 12) && (chk_word <= 23));
  assign chk_log2k = (chk_word == 16) || (chk_word == 17) || (chk_word == 19) ||
      (chk_word == 21) || (chk_word == 23);
  assign chk_log2k_bad = chk_log2k && ((wb_dat_i[3:0] < 4'd4) || (wb_dat_i[3:0] > 4'd12));
  assign chk_start_bad = (chk_word == 4) && wb_dat_i[0] && (csr_host_busy_i || !csr_host_start_ok_i);
  assign chk_exp_err = !chk_mapped || (!wb_we_i && chk_result && csr_host_busy_i) ||
      (wb_we_i && ((wb_sel_i != 4'hF) || chk_ro || (chk_cfg && csr_host_busy_i) ||
                   chk_log2k_bad || chk_start_bad));

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_accept |=> (wb_ack_o != wb_err_o))
  else $error("puf_selftest_host_if_chk: accepted request without exactly one response");

  a_no_spurious_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_accept |=> (!wb_ack_o && !wb_err_o))
  else $error("puf_selftest_host_if_chk: response without a request");

  a_err_cases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_accept |=> (wb_err_o == $past(
      chk_exp_err
  )))
  else $error("puf_selftest_host_if_chk: ERR disagrees with the register map");

  a_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_ack_o |-> (wb_dat_o == '0))
  else $error("puf_selftest_host_if_chk: read data outside an ACK");

  a_stall_result_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_stall_o |-> (chk_req && !wb_we_i && chk_result && !csr_host_busy_i))
  else $error("puf_selftest_host_if_chk: stall outside an idle RESULT read");

  a_stall_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_stall_o ##1 (chk_req && $stable(
      wb_adr_i
  ) && $stable(
      wb_we_i
  )) |-> !wb_stall_o)
  else $error("puf_selftest_host_if_chk: RESULT read stalled twice");

  /* verilator lint_on SYNCASYNCNET */

endmodule
