// Bound checker of puf_link_host_if: Wishbone B4 pipelined response protocol,
// no stall, registered read data, and CSR strobes only for ACKed requests
// (specification section 10). Simulation and formal only.
module puf_link_host_if_chk
  import puf_link_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            wb_cyc_i,
    input logic                            wb_stb_i,
    input logic                            wb_we_i,
    input logic          [            3:0] wb_sel_i,
    input logic          [LINK_WORD_W-1:0] wb_dat_o,
    input logic                            wb_ack_o,
    input logic                            wb_err_o,
    input logic                            wb_stall_o,
    // A checker reads only the fields its properties need.
    /* verilator lint_off UNUSEDSIGNAL */
    input link_csr_req_t                   host_csr_req_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [LINK_WORD_W-1:0] csr_host_rdata_i
);

  logic chk_req;

  assign chk_req = wb_cyc_i && wb_stb_i;

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_stall_o);
  a_resp_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_req |=> (wb_ack_o != wb_err_o));
  a_no_resp_without_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_req |=> !wb_ack_o && !wb_err_o);
  a_subword_write_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_req && wb_we_i && (wb_sel_i != 4'hF) |=> wb_err_o);
  a_dat_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_ack_o |-> (wb_dat_o == '0));
  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_csr_req_o.rd |=> wb_ack_o && (wb_dat_o == $past(
      csr_host_rdata_i
  )));
  a_csr_strobe_acked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_csr_req_o.wr || host_csr_req_o.rd |=> wb_ack_o);
  a_csr_strobe_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_csr_req_o.wr || host_csr_req_o.rd |-> chk_req);
  a_csr_strobe_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(host_csr_req_o.wr && host_csr_req_o.rd));

  /* verilator lint_on SYNCASYNCNET */

endmodule
