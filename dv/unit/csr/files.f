rtl/common/pds_pkg.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/common/pds_jrow_if.sv
rtl/common/pds_fifo.sv
rtl/csr/pds_csr_pkg.sv
rtl/csr/pds_csr_line_if.sv
rtl/csr/pds_csr_regs.sv
rtl/csr/pds_csr_lines.sv
rtl/csr/pds_csr_rowwalk.sv
rtl/csr/pds_csr_words.sv
rtl/csr/pds_csr_cursor.sv
rtl/csr/pds_csr.sv
rtl/checkers/pds_hs_chk.sv
rtl/checkers/pds_fifo_chk.sv
rtl/checkers/pds_common_bind.sv
rtl/checkers/pds_csr_chk.sv
dv/unit/csr/tb_pds_csr.sv
