[tasks]
row_bmc q2 bmc
row_cover q2 cover
index_bmc q0 bmc
value_bmc q1 bmc
row_progress q2p progress
index_progress q0p progress
row_content q2c content

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 16
progress: mode bmc
progress: depth 24
content: mode bmc
content: depth 13
timeout 900

[engines]
smtbmc bitwuzla

[script]
q0: read_slang -G QUEUE=0 --top pds_csr_cursor_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_cursor_fv.sv
q1: read_slang -G QUEUE=1 --top pds_csr_cursor_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_cursor_fv.sv
q2: read_slang -G QUEUE=2 --top pds_csr_cursor_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_cursor_fv.sv
q0p: read_slang -G QUEUE=0 -G PROGRESS=1 --top pds_csr_cursor_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_cursor_fv.sv
q2p: read_slang -G QUEUE=2 -G PROGRESS=1 --top pds_csr_cursor_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_cursor_fv.sv
q2c: read_slang -G QUEUE=2 -G CONTENT=1 --top pds_csr_cursor_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr_cursor_fv.sv
prep -top pds_csr_cursor_fv
memory_map
opt -fast

[files]
../../rtl/common/pds_pkg.sv
../../rtl/common/pds_fifo.sv
../../rtl/csr/pds_csr_pkg.sv
../../rtl/csr/pds_csr_rowwalk.sv
../../rtl/csr/pds_csr_words.sv
../../rtl/csr/pds_csr_cursor.sv
pds_csr_cursor_fv.sv
