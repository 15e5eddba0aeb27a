// puf_auth key register: K, taken whole from the key port (HEAD) or word by
// word from the ARM's write-only KEY registers, readable by no register and
// cleared at every zeroization (authentication specification sections 8, 10).
module puf_auth_keyreg
  import puf_auth_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    fsm_key_take_i,
    input  logic [    AU_KEY_W-1:0] key_i,
    input  logic                    csr_key_wr_i,
    input  logic [AU_KEY_IDX_W-1:0] csr_key_index_i,
    input  logic [   AU_WORD_W-1:0] csr_key_wdata_i,
    input  logic                    fsm_key_zeroize_i,
    output logic [    AU_KEY_W-1:0] keyreg_hmac_key_o,
    output logic                    keyreg_fsm_present_o
);

  logic [AU_KEY_WORDS-1:0][AU_WORD_W-1:0] keyreg_key_d;
  logic [AU_KEY_WORDS-1:0][AU_WORD_W-1:0] keyreg_key_q;
  logic                                   keyreg_present_q;
  logic                                   keyreg_en;

  // KEY[0] carries bytes 0..3 of K, the most significant word.
  always_comb begin
    keyreg_key_d = keyreg_key_q;
    if (fsm_key_zeroize_i) begin
      keyreg_key_d = '0;
    end else if (fsm_key_take_i) begin
      keyreg_key_d = key_i;
    end else if (csr_key_wr_i) begin
      keyreg_key_d[AU_KEY_WORDS-1-int'(csr_key_index_i)] = csr_key_wdata_i;
    end
  end

  assign keyreg_en = fsm_key_zeroize_i || fsm_key_take_i || csr_key_wr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keyreg_key_q <= '0;
      keyreg_present_q <= 1'b0;
    end else if (keyreg_en) begin
      keyreg_key_q <= keyreg_key_d;
      keyreg_present_q <= !fsm_key_zeroize_i;
    end
  end

  assign keyreg_hmac_key_o = keyreg_key_q;
  assign keyreg_fsm_present_o = keyreg_present_q;

endmodule
