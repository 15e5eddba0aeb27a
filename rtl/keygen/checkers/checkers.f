rtl/sha256/checkers/puf_sha256_chk.sv
rtl/keygen/checkers/puf_kg_rep_chk.sv
rtl/keygen/checkers/puf_kg_bch_enc_chk.sv
rtl/keygen/checkers/puf_kg_bch_syn_chk.sv
rtl/keygen/checkers/puf_kg_bch_bm_chk.sv
rtl/keygen/checkers/puf_kg_bch_chien_chk.sv
rtl/keygen/checkers/puf_kg_bch_dec_chk.sv
rtl/keygen/checkers/puf_kg_kdf_chk.sv
rtl/keygen/checkers/puf_kg_host_if_chk.sv
rtl/keygen/checkers/puf_kg_csr_chk.sv
rtl/keygen/checkers/puf_kg_fsm_chk.sv
rtl/keygen/checkers/puf_kg_helper_buf_chk.sv
rtl/keygen/checkers/puf_kg_keyreg_chk.sv
rtl/keygen/checkers/puf_keygen_top_chk.sv
rtl/keygen/checkers/puf_keygen_bind.sv
rtl/sha256/checkers/puf_sha256_bind.sv
rtl/keygen/checkers/puf_kg_fsm_prop.sv
rtl/keygen/checkers/puf_kg_csr_prop.sv
rtl/keygen/checkers/puf_kg_bch_dec_prop.sv
rtl/keygen/checkers/puf_kg_keyreg_prop.sv
rtl/keygen/checkers/puf_keygen_prop_bind.sv
