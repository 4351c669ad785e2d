rtl/common/pds_pkg.sv
rtl/common/pds_vissue_if.sv
rtl/common/pds_vrf_rd_if.sv
rtl/common/pds_vrf_wr_if.sv
rtl/common/pds_preg_rd_if.sv
rtl/common/pds_sreg_rd_if.sv
rtl/common/pds_sreg_wr_if.sv
rtl/common/pds_agu_if.sv
rtl/common/pds_lsu_status_if.sv
rtl/common/pds_vmport_if.sv
rtl/csr/pds_csr_line_if.sv
rtl/common/pds_trace_if.sv
rtl/macros/fakeram7_2048x39.sv
rtl/common/pds_ram_vmcol.sv
rtl/vlsu/pds_vlsu_bank.sv
rtl/vlsu/pds_vlsu_fixed.sv
rtl/common/pds_fifo.sv
rtl/vlsu/pds_vlsu_port.sv
rtl/vlsu/pds_vlsu_arb.sv
rtl/vlsu/pds_vlsu_pick.sv
rtl/vlsu/pds_vlsu_sched.sv
rtl/vlsu/pds_vlsu.sv
rtl/checkers/pds_vlsu_chk.sv
dv/unit/vlsu/tb_pds_vlsu.sv
