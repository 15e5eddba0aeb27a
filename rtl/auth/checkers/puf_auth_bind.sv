// Attaches the bound checker modules to every instance of the authentication
// sequencer's units. Compiled for simulation and formal only, never for
// synthesis.
bind puf_auth_host_if puf_auth_host_if_chk u_host_if_chk (.*);
bind puf_auth_hmac puf_auth_hmac_chk u_hmac_chk (.*);
bind puf_auth_keyreg puf_auth_keyreg_chk u_keyreg_chk (.*);
bind puf_auth_skreg puf_auth_skreg_chk u_skreg_chk (.*);
bind puf_auth_fsm puf_auth_fsm_chk #(.ROLE(ROLE)) u_fsm_chk (.*);
bind puf_auth puf_auth_top_chk #(
    .ROLE(ROLE)
) u_top_chk (
    .secret_key(u_keyreg.keyreg_key_q),
    .secret_mid_i(u_hmac.hmac_mid_i_q),
    .secret_mid_o(u_hmac.hmac_mid_o_q),
    .secret_prov_k(u_csr.csr_prov_k_q),
    .prov_load(fsm_csr_status.prov_load),
    .prov_clear(u_csr.csr_clear_q),
    .*
);
