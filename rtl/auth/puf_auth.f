rtl/sha256/puf_sha256_pkg.sv
rtl/auth/puf_auth_pkg.sv
rtl/sha256/puf_sha256.sv
rtl/auth/puf_auth_host_if.sv
rtl/auth/puf_auth_csr.sv
rtl/auth/puf_auth_keyreg.sv
rtl/auth/puf_auth_hmac.sv
rtl/auth/puf_auth_lock.sv
rtl/auth/puf_auth_skreg.sv
rtl/auth/puf_auth_fsm.sv
rtl/auth/puf_auth.sv
