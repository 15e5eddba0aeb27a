// Bound checker of puf_auth_host_if: one registered ACK or ERR per request,
// read data only with an ACK, no stall, and a read of a KEY register always
// ERR (authentication specification 11). Simulation and formal only.
module puf_auth_host_if_chk
  import puf_auth_pkg::*;
(
    input logic                 clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                 wb_cyc_i,
    input logic                 wb_stb_i,
    input logic                 wb_we_i,
    input logic [         11:0] wb_adr_i,
    input logic [          3:0] wb_sel_i,
    input logic [AU_WORD_W-1:0] wb_dat_o,
    input logic                 wb_ack_o,
    input logic                 wb_err_o,
    input logic                 wb_stall_o
);

  localparam logic [11:0] KEY_WINDOW_MASK = 12'hFE0;

  logic chk_req;
  logic chk_key_read;
  logic chk_sub_word_write;

  assign chk_req = wb_cyc_i && wb_stb_i;
  assign chk_key_read = chk_req && !wb_we_i && ((wb_adr_i & KEY_WINDOW_MASK) == AU_ADDR_KEY);
  assign chk_sub_word_write = chk_req && wb_we_i && (wb_sel_i != 4'hF);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {wb_ack_o, wb_err_o, wb_stall_o}
  ));
  a_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_stall_o);
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_ack_o && wb_err_o));
  a_response_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_req |=> (wb_ack_o || wb_err_o));
  a_no_response_without_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_req |=> !(wb_ack_o || wb_err_o));
  a_data_only_with_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_ack_o |-> wb_dat_o == '0);
  a_key_read_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_key_read |=> wb_err_o);
  a_sub_word_write_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_sub_word_write |=> wb_err_o);

endmodule
