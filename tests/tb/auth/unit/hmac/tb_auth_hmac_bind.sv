// Binds the HMAC engine's checker in the unit bench (the block's bind file
// also binds units this bench does not build).
bind puf_auth_hmac puf_auth_hmac_chk u_hmac_chk (.*);
