rtl/common/pds_pkg.sv
rtl/common/pds_preg_rd_if.sv
rtl/common/pds_dbg_if.sv
rtl/common/pds_sissue_if.sv
rtl/common/pds_sreg_rd_if.sv
rtl/common/pds_sreg_wr_if.sv
rtl/common/pds_fflags_if.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/common/pds_dmactl_if.sv
rtl/common/pds_trace_if.sv
rtl/scalar/pds_scalar_alu.sv
rtl/scalar/pds_scalar_mul.sv
rtl/scalar/pds_scalar.sv
rtl/checkers/pds_scalar_chk.sv
dv/unit/scalar/scalar_model_pkg.sv
dv/unit/scalar/tb_pds_scalar.sv
