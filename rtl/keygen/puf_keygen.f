rtl/sha256/puf_sha256_pkg.sv
rtl/keygen/puf_keygen_pkg.sv
rtl/puf_ram_1r1w.sv
rtl/sha256/puf_sha256.sv
rtl/keygen/puf_kg_rep.sv
rtl/keygen/puf_kg_bch_enc.sv
rtl/keygen/puf_kg_bch_syn.sv
rtl/keygen/puf_kg_bch_bm.sv
rtl/keygen/puf_kg_bch_chien.sv
rtl/keygen/puf_kg_bch_dec.sv
rtl/keygen/puf_kg_kdf.sv
rtl/keygen/puf_kg_host_if.sv
rtl/keygen/puf_kg_csr.sv
rtl/keygen/puf_kg_fsm.sv
rtl/keygen/puf_kg_helper_buf.sv
rtl/keygen/puf_kg_keyreg.sv
rtl/keygen/puf_keygen.sv
