[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --top pds_csr_lines_fv pds_pkg.sv pds_csr_pkg.sv pds_csr_line_if.sv pds_csr_lines.sv pds_csr_lines_fv.sv
prep -top pds_csr_lines_fv
memory_map
opt -fast

[files]
../../rtl/common/pds_pkg.sv
../../rtl/csr/pds_csr_pkg.sv
../../rtl/csr/pds_csr_line_if.sv
../../rtl/csr/pds_csr_lines.sv
pds_csr_lines_fv.sv
