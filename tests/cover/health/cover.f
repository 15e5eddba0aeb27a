tests/cover/health/puf_health_cov.sv
tests/cover/health/health_cover_bind.sv
