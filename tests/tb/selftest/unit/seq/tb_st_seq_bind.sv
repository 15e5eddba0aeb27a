bind puf_selftest_seq puf_selftest_seq_chk #(.N_STAGES(N_STAGES)) u_seq_chk (.*);
