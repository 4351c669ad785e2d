rtl/common/pds_pkg.sv
rtl/common/pds_vrf_rd_if.sv
rtl/common/pds_vrf_wr_if.sv
rtl/common/pds_preg_rd_if.sv
rtl/common/pds_preg_wr_if.sv
rtl/common/pds_dbg_if.sv
rtl/common/pds_sissue_if.sv
rtl/common/pds_sreg_rd_if.sv
rtl/common/pds_sreg_wr_if.sv
rtl/common/pds_fflags_if.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/common/pds_dmactl_if.sv
rtl/common/pds_trace_if.sv
rtl/vrf/pds_vrf.sv
rtl/scalar/pds_scalar_alu.sv
rtl/scalar/pds_scalar_mul.sv
rtl/scalar/pds_scalar.sv
rtl/checkers/pds_vrf_chk.sv
rtl/checkers/pds_scalar_chk.sv
dv/unit/regs/tb_pds_regs.sv
