rtl/common/pds_pkg.sv
rtl/common/pds_fp_pkg.sv
rtl/common/pds_vissue_if.sv
rtl/common/pds_vrf_rd_if.sv
rtl/common/pds_vrf_wr_if.sv
rtl/common/pds_preg_rd_if.sv
rtl/common/pds_sreg_rd_if.sv
rtl/common/pds_fflags_if.sv
rtl/common/pds_trace_if.sv
rtl/vfma/pds_vfma_lzc.sv
rtl/vfma/pds_vfma_unpack.sv
rtl/vfma/pds_vfma_fp_lane.sv
rtl/vfma/pds_vfma_int_lane.sv
rtl/vfma/pds_vfma.sv
rtl/checkers/pds_vfma_chk.sv
dv/unit/vfma/tb_pds_vfma.sv
