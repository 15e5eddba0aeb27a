rtl/sha256/puf_sha256_pkg.sv
rtl/sha256/puf_sha256.sv
