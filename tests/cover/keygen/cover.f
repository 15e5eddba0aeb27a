tests/cover/keygen/puf_kg_fsm_cov.sv
tests/cover/keygen/puf_kg_dec_cov.sv
tests/cover/keygen/puf_kg_keyreg_cov.sv
tests/cover/keygen/keygen_cover_bind.sv
