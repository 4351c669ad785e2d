[tasks]
bmc

[options]
mode bmc
depth 19
# The limit is wall time, and in CI the proofs share the cores with the other checks.
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang --top pds_csr_fv pds_pkg.sv pds_cfg_if.sv pds_cfg_load_if.sv pds_csr_line_if.sv pds_jrow_if.sv pds_fifo.sv pds_csr_pkg.sv pds_csr_regs.sv pds_csr_lines.sv pds_csr_rowwalk.sv pds_csr_words.sv pds_csr_cursor.sv pds_csr.sv pds_csr_fv.sv
prep -top pds_csr_fv
memory_map
opt -fast

[files]
../../rtl/common/pds_pkg.sv
../../rtl/common/pds_cfg_if.sv
../../rtl/common/pds_cfg_load_if.sv
../../rtl/csr/pds_csr_line_if.sv
../../rtl/common/pds_jrow_if.sv
../../rtl/common/pds_fifo.sv
../../rtl/csr/pds_csr_pkg.sv
../../rtl/csr/pds_csr_regs.sv
../../rtl/csr/pds_csr_lines.sv
../../rtl/csr/pds_csr_rowwalk.sv
../../rtl/csr/pds_csr_words.sv
../../rtl/csr/pds_csr_cursor.sv
../../rtl/csr/pds_csr.sv
pds_csr_fv.sv
