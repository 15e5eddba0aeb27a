rtl/auth/checkers/puf_auth_host_if_chk.sv
rtl/auth/checkers/puf_auth_hmac_chk.sv
rtl/auth/checkers/puf_auth_keyreg_chk.sv
rtl/auth/checkers/puf_auth_skreg_chk.sv
rtl/auth/checkers/puf_auth_fsm_chk.sv
rtl/auth/checkers/puf_auth_top_chk.sv
rtl/auth/checkers/puf_auth_bind.sv
