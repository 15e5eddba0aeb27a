// Cover points bound into the key register (key generator specification
// section 14): a key released and acknowledged, cleared by KEY_CLEAR while
// valid; a load while a key is still valid cannot happen (a command's start
// edge clears the key, sections 10.1 and 14), so it is asserted instead.
module puf_kg_keyreg_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic fsm_key_load_i,
    input logic csr_key_revoke_i,
    input logic key_ack_i,
    input logic key_valid_o
);

  c_key_acknowledged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o && key_ack_i);
  // KEY_CLEAR and a start drop key_valid_o in their CTRL write's acceptance
  // cycle (the revoke); their registered clear never meets a valid key.
  c_key_cleared_while_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o && csr_key_revoke_i);
  a_no_key_load_while_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(key_valid_o && fsm_key_load_i));

endmodule
