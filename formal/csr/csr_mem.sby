[options]
mode prove
timeout 400

[engines]
abc pdr

[script]
read_slang -G OUTSTANDING=2 --top pds_csr_mem_fv pds_pkg.sv pds_vmport_if.sv pds_csr_pkg.sv pds_csr_mem.sv pds_csr_mem_fv.sv
prep -top pds_csr_mem_fv

[files]
../../rtl/common/pds_pkg.sv
../../rtl/common/pds_vmport_if.sv
../../rtl/csr/pds_csr_pkg.sv
../../rtl/csr/pds_csr_mem.sv
pds_csr_mem_fv.sv
