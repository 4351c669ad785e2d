[tasks]
index_bmc q0 bmc
value_bmc q1 bmc lanes
value_mask q1 bmc mask
row_bmc q2 bmc
jacc_bmc jacc bmc
index_cover q0 cover
value_cover q1 cover
row_cover q2 cover
jacc_cover jacc cover

[options]
bmc: mode bmc
index_bmc: depth 13
value_bmc: depth 13
value_mask: depth 13
row_bmc: depth 8
jacc_bmc: depth 14
cover: mode cover
index_cover: depth 14
value_cover: depth 14
row_cover: depth 14
# The last row number waits for JACC to add its block end into a bank.
jacc_cover: depth 16
# The JACC and value tasks take up to about 650 s of one core with real array data.
timeout 1500

[engines]
smtbmc bitwuzla

[script]
q0: read_slang -G QUEUE=0 --top pds_csr_walk_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk_stub.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_walk_fv.sv
q1: read_slang -G QUEUE=1 --top pds_csr_walk_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk_stub.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_walk_fv.sv
q2: read_slang -G QUEUE=2 --top pds_csr_walk_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk_stub.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_walk_fv.sv
jacc: read_slang -G JACC=1 -G NZ=16 --top pds_csr_walk_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk_stub.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_walk_fv.sv
prep -top pds_csr_walk_fv
memory_map
opt -fast
lanes: chformal -remove c:*a_val_mask
mask: chformal -remove c:*a_lane c:*a_count c:*a_once c:*a_inside c:*a_all_out c:*a_granted c:*a_error

[files]
../../rtl/common/pds_pkg.sv
../../rtl/common/pds_fifo.sv
../../rtl/csr/pds_csr_pkg.sv
pds_csr_rowwalk_stub.sv
../../rtl/csr/pds_csr_words.sv
../../rtl/csr/pds_csr_cursor.sv
pds_csr_walk_fv.sv
