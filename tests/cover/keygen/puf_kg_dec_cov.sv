// Cover points bound into the BCH decoder (key generator specification
// section 7): a decode without errors, with one to t-1, with exactly t
// corrections, and a failure.
module puf_kg_dec_cov
  import puf_keygen_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       dec_fsm_done_o,
    input logic       dec_fsm_fail_o,
    input logic [3:0] dec_csr_outer_o
);

  c_decode_no_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      dec_fsm_done_o && !dec_fsm_fail_o && (dec_csr_outer_o == 4'd0));
  c_decode_below_t :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      dec_fsm_done_o && !dec_fsm_fail_o && (dec_csr_outer_o != 4'd0) &&
      (dec_csr_outer_o < 4'(KG_T)));
  c_decode_at_t :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      dec_fsm_done_o && !dec_fsm_fail_o && (dec_csr_outer_o == 4'(KG_T)));
  c_decode_failure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dec_fsm_done_o && dec_fsm_fail_o);

endmodule
