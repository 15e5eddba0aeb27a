// Bench checker bound to puf_kg_kdf inside the top bench: after a zeroize
// edge the midstate register V (a function of w) is 0 (key generator
// specification sections 9 and 15).
`timescale 1ns / 1ps
module tb_kg_zero_kdf (
    input logic         clk_i,
    input logic         fsm_all_zeroize_i,
    input logic [255:0] kdf_sha_state_o
);

  bit zeroize_q = 1'b0;

  always @(negedge clk_i) begin
    if (zeroize_q && kdf_sha_state_o !== '0) begin
      $display("TEST FAILED midstate V not cleared by zeroize (%t)", $realtime);
    end
    zeroize_q = fsm_all_zeroize_i === 1'b1;
  end

endmodule
