// Attaches the bound checker modules to every instance of the puf_selftest
// units. Compiled for simulation only, never for synthesis.
bind puf_selftest puf_selftest_top_chk #(.N_STAGES(N_STAGES)) u_top_chk (.*);
bind puf_selftest_seq puf_selftest_seq_chk #(.N_STAGES(N_STAGES)) u_seq_chk (.*);
bind puf_selftest_host_if puf_selftest_host_if_chk #(.N_STAGES(N_STAGES)) u_host_if_chk (.*);
bind puf_selftest_csr puf_selftest_csr_chk u_csr_chk (.*);
bind puf_selftest_count puf_selftest_count_chk u_count_chk (.*);
