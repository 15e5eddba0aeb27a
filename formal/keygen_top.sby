# puf_keygen top: every property module of the key generator proved at once at
# REP_LEN 5, with the FSM's start-request assumptions asserted (KEYGEN_PROOF_TOP).

[options]
mode prove
# The unit properties together; the induction closes in 3 steps. memory_map
# turns the phase decode ROM and the helper RAM into logic.
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D KEYGEN_PROOF_TOP -G REP_LEN=5 --top puf_keygen -f files.f
prep -top puf_keygen
memory_map

# The bind file names every unit with a property module, so every proof
# reads the whole key generator.
[file files.f]
puf_keygen_pkg.sv
puf_ram_1r1w.sv
puf_sha256_pkg.sv
puf_sha256.sv
puf_kg_rep.sv
puf_kg_bch_enc.sv
puf_kg_bch_syn.sv
puf_kg_bch_bm.sv
puf_kg_bch_chien.sv
puf_kg_bch_dec.sv
puf_kg_kdf.sv
puf_kg_host_if.sv
puf_kg_csr.sv
puf_kg_fsm.sv
puf_kg_helper_buf.sv
puf_kg_keyreg.sv
puf_keygen.sv
puf_kg_fsm_prop.sv
puf_kg_bch_dec_prop.sv
puf_kg_keyreg_prop.sv
puf_kg_csr_prop.sv
puf_keygen_prop_bind.sv

# Paths are relative to formal/, where run_formal.py starts sby.
[files]
../rtl/keygen/puf_keygen_pkg.sv
../rtl/puf_ram_1r1w.sv
../rtl/sha256/puf_sha256_pkg.sv
../rtl/sha256/puf_sha256.sv
../rtl/keygen/puf_kg_rep.sv
../rtl/keygen/puf_kg_bch_enc.sv
../rtl/keygen/puf_kg_bch_syn.sv
../rtl/keygen/puf_kg_bch_bm.sv
../rtl/keygen/puf_kg_bch_chien.sv
../rtl/keygen/puf_kg_bch_dec.sv
../rtl/keygen/puf_kg_kdf.sv
../rtl/keygen/puf_kg_host_if.sv
../rtl/keygen/puf_kg_csr.sv
../rtl/keygen/puf_kg_fsm.sv
../rtl/keygen/puf_kg_helper_buf.sv
../rtl/keygen/puf_kg_keyreg.sv
../rtl/keygen/puf_keygen.sv
../rtl/keygen/checkers/puf_kg_fsm_prop.sv
../rtl/keygen/checkers/puf_kg_bch_dec_prop.sv
../rtl/keygen/checkers/puf_kg_keyreg_prop.sv
../rtl/keygen/checkers/puf_kg_csr_prop.sv
../rtl/keygen/checkers/puf_keygen_prop_bind.sv
