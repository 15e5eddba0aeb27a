// Binds the sequencer's checker in the unit bench (the block's bind file
// also binds units this bench does not build).
bind puf_auth_fsm puf_auth_fsm_chk #(.ROLE(ROLE)) u_fsm_chk (.*);
