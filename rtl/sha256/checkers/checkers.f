rtl/sha256/checkers/puf_sha256_chk.sv
rtl/sha256/checkers/puf_sha256_bind.sv
