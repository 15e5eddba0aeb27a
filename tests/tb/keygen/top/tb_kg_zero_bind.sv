// Attaches the top bench's zeroization checkers to the key generator's
// units through their specified ports (key generator specification
// section 18).
bind puf_kg_fsm tb_kg_zero_fsm u_tb_zero_fsm (.*);
bind puf_kg_rep tb_kg_zero_rep u_tb_zero_rep (.*);
bind puf_sha256 tb_kg_zero_sha u_tb_zero_sha (.*);
bind puf_kg_bch_enc tb_kg_zero_enc u_tb_zero_enc (.*);
bind puf_kg_kdf tb_kg_zero_kdf u_tb_zero_kdf (.*);
