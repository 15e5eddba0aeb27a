// Attaches the key generator's cover modules to its units through their
// specified ports (specification section 18); coverage builds only. A bench
// without one of the units binds nothing there.
bind puf_kg_fsm puf_kg_fsm_cov u_kg_fsm_cov (.*);
bind puf_kg_bch_dec puf_kg_dec_cov u_kg_dec_cov (.*);
bind puf_kg_keyreg puf_kg_keyreg_cov u_kg_keyreg_cov (.*);
