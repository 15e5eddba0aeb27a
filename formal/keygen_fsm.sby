# puf_kg_fsm: k-induction of its proof properties at REP_LEN 5 (default), 1 and 15.
[tasks]
r5
r1
r15

[options]
mode prove
# The base case spans reset, a start cycle and a phase; the induction closes
# in 3 steps. The phase decode becomes a ROM in proc; memory_map turns it back
# into logic so that the induction sees its contents.
depth 4

[engines]
smtbmc yices

[script]
r5: read_slang -D FORMAL -G REP_LEN=5 --top puf_kg_fsm -f files.f
r1: read_slang -D FORMAL -G REP_LEN=1 --top puf_kg_fsm -f files.f
r15: read_slang -D FORMAL -G REP_LEN=15 --top puf_kg_fsm -f files.f
prep -top puf_kg_fsm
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
