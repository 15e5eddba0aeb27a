// Attaches the bound checker modules to every instance of the key generator's
// units (the SHA-256 core's checker: rtl/sha256/checkers/puf_sha256_bind.sv). Compiled for simulation and formal only, never for synthesis.
bind puf_kg_rep puf_kg_rep_chk #(.REP_LEN(REP_LEN)) u_rep_chk (.*);
bind puf_kg_bch_enc puf_kg_bch_enc_chk u_bch_enc_chk (.*);
bind puf_kg_bch_syn puf_kg_bch_syn_chk u_bch_syn_chk (.*);
bind puf_kg_bch_bm puf_kg_bch_bm_chk u_bch_bm_chk (.*);
bind puf_kg_bch_chien puf_kg_bch_chien_chk u_bch_chien_chk (.*);
bind puf_kg_bch_dec puf_kg_bch_dec_chk u_bch_dec_chk (.*);
bind puf_kg_kdf puf_kg_kdf_chk #(.REP_LEN(REP_LEN)) u_kdf_chk (.*);
bind puf_kg_host_if puf_kg_host_if_chk #(.REP_LEN(REP_LEN)) u_host_if_chk (.*);
bind puf_kg_csr puf_kg_csr_chk u_csr_chk (.*);
bind puf_kg_fsm puf_kg_fsm_chk #(.REP_LEN(REP_LEN)) u_fsm_chk (.*);
bind puf_kg_helper_buf puf_kg_helper_buf_chk #(.REP_LEN(REP_LEN)) u_helper_buf_chk (.*);
bind puf_kg_keyreg puf_kg_keyreg_chk u_keyreg_chk (.*);
bind puf_keygen puf_keygen_top_chk #(
    .REP_LEN(REP_LEN)
) u_top_chk (
    .rep_cw(u_rep.rep_cw_q),
    .*
);
