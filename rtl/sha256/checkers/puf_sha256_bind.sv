// Attaches the SHA-256 core's bound checker to every instance of the core, in
// whichever block instantiates it. Compiled for simulation and formal only.
bind puf_sha256 puf_sha256_chk u_sha256_chk (.*);
