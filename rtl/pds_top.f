// PACKAGE
rtl/common/pds_pkg.sv
rtl/common/pds_fp_pkg.sv

// INTERFACES
rtl/common/pds_agu_if.sv
rtl/common/pds_bundle_if.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/common/pds_dbg_if.sv
rtl/common/pds_dmactl_if.sv
rtl/common/pds_fflags_if.sv
rtl/common/pds_irq_if.sv
rtl/common/pds_jacc_op_if.sv
rtl/common/pds_jacc_status_if.sv
rtl/common/pds_jrow_if.sv
rtl/common/pds_lsu_status_if.sv
rtl/common/pds_preg_rd_if.sv
rtl/common/pds_preg_wr_if.sv
rtl/common/pds_progwr_if.sv
rtl/common/pds_regbus_if.sv
rtl/common/pds_runctl_if.sv
rtl/common/pds_sissue_if.sv
rtl/common/pds_sreg_rd_if.sv
rtl/common/pds_sreg_wr_if.sv
rtl/common/pds_trace_if.sv
rtl/common/pds_vissue_if.sv
rtl/common/pds_vmport_if.sv
rtl/csr/pds_csr_line_if.sv
rtl/common/pds_vrf_rd_if.sv
rtl/common/pds_vrf_wr_if.sv

// COMMON BLOCKS
rtl/common/pds_fifo.sv
rtl/common/pds_ram_prog.sv
rtl/common/pds_ram_vmcol.sv
rtl/common/pds_loop_end.sv

// UNITS AND TOP
rtl/decode/pds_decode_pkg.sv
rtl/valu/pds_valu_pkg.sv
rtl/jacc/pds_jacc_pkg.sv
rtl/csr/pds_csr_pkg.sv
rtl/fetch/pds_fetch.sv
rtl/decode/pds_decode_bundle.sv
rtl/decode/pds_decode_hold.sv
rtl/decode/pds_decode.sv
rtl/scalar/pds_scalar_alu.sv
rtl/scalar/pds_scalar_mul.sv
rtl/scalar/pds_scalar.sv
rtl/ctrl/pds_ctrl_pkg.sv
rtl/ctrl/pds_ctrl_page.sv
rtl/ctrl/pds_ctrl_switch.sv
rtl/ctrl/pds_ctx.sv
rtl/ctrl/pds_ctrl_host.sv
rtl/ctrl/pds_ctrl.sv
rtl/vrf/pds_vrf.sv
rtl/vfma/pds_vfma_lzc.sv
rtl/vfma/pds_vfma_unpack.sv
rtl/vfma/pds_vfma_fp_lane.sv
rtl/vfma/pds_vfma_int_lane.sv
rtl/vfma/pds_vfma.sv
rtl/valu/pds_valu_fround.sv
rtl/valu/pds_valu_fadd.sv
rtl/valu/pds_valu_int.sv
rtl/valu/pds_valu_cmp.sv
rtl/valu/pds_valu_fcmp.sv
rtl/valu/pds_valu_f2i.sv
rtl/valu/pds_valu_i2f.sv
rtl/valu/pds_valu_cvt.sv
rtl/valu/pds_valu_shuf.sv
rtl/valu/pds_valu_seg_combine.sv
rtl/valu/pds_valu_seg_tree.sv
rtl/valu/pds_valu_seg_join.sv
rtl/valu/pds_valu_seg.sv
rtl/valu/pds_valu.sv
rtl/agu/pds_agu_stream.sv
rtl/agu/pds_agu.sv
rtl/vlsu/pds_vlsu_bank.sv
rtl/vlsu/pds_vlsu_port.sv
rtl/vlsu/pds_vlsu_arb.sv
rtl/vlsu/pds_vlsu_fixed.sv
rtl/vlsu/pds_vlsu_pick.sv
rtl/vlsu/pds_vlsu_sched.sv
rtl/vlsu/pds_vlsu.sv
rtl/dma/pds_dma_own.sv
rtl/dma/pds_dma_rd.sv
rtl/dma/pds_dma_wr.sv
rtl/dma/pds_dma_vm.sv
rtl/dma/pds_dma_channel.sv
rtl/dma/pds_dma.sv
rtl/jacc/pds_jacc_prod.sv
rtl/jacc/pds_jacc_acc.sv
rtl/jacc/pds_jacc_cvt.sv
rtl/jacc/pds_jacc_rd.sv
rtl/jacc/pds_jacc.sv
rtl/csr/pds_csr_regs.sv
rtl/csr/pds_csr_lines.sv
rtl/csr/pds_csr_rowwalk.sv
rtl/csr/pds_csr_words.sv
rtl/csr/pds_csr_cursor.sv
rtl/csr/pds_csr.sv
rtl/pds_top.sv
