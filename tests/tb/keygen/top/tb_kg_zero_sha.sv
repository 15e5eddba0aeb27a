// Bench checker bound to puf_sha256 inside the top bench: after a
// zeroize edge the digest output is 0 (key generator specification section
// 15).
`timescale 1ns / 1ps
module tb_kg_zero_sha (
    input logic         clk_i,
    input logic         fsm_all_zeroize_i,
    input logic [255:0] sha_fsm_digest_o
);

  bit zeroize_q = 1'b0;

  always @(negedge clk_i) begin
    if (zeroize_q && sha_fsm_digest_o !== '0) begin
      $display("TEST FAILED SHA-256 digest not cleared by zeroize (%t)", $realtime);
    end
    zeroize_q = fsm_all_zeroize_i === 1'b1;
  end

endmodule
