[tasks]
spmv_bmc spmv bmc
jacc_bmc jacc bmc
spmv_cover spmv cover
jacc_cover jacc cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
spmv: read_slang --top pds_csr_rowwalk_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_rowwalk_fv.sv
jacc: read_slang -G JACC=1 -G NZ=16 --top pds_csr_rowwalk_fv pds_pkg.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_rowwalk.sv pds_csr_rowwalk_fv.sv
prep -top pds_csr_rowwalk_fv
memory_map
opt -fast

[files]
../../rtl/common/pds_pkg.sv
../../rtl/common/pds_fifo.sv
../../rtl/csr/pds_csr_pkg.sv
../../rtl/csr/pds_csr_rowwalk.sv
pds_csr_rowwalk_fv.sv
