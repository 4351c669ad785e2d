rtl/common/pds_pkg.sv
rtl/common/pds_fp_pkg.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/common/pds_jrow_if.sv
rtl/common/pds_jacc_op_if.sv
rtl/common/pds_jacc_status_if.sv
rtl/common/pds_fifo.sv
rtl/jacc/pds_jacc_pkg.sv
rtl/jacc/pds_jacc_prod.sv
rtl/jacc/pds_jacc_acc.sv
rtl/jacc/pds_jacc_cvt.sv
rtl/jacc/pds_jacc_rd.sv
rtl/jacc/pds_jacc.sv
rtl/checkers/pds_hs_chk.sv
rtl/checkers/pds_fifo_chk.sv
rtl/checkers/pds_common_bind.sv
rtl/checkers/pds_jacc_chk.sv
dv/unit/jacc/tb_pds_jacc.sv
