rtl/common/pds_pkg.sv
rtl/common/pds_runctl_if.sv
rtl/common/pds_progwr_if.sv
rtl/common/pds_vmport_if.sv
rtl/common/pds_regbus_if.sv
rtl/common/pds_dbg_if.sv
rtl/common/pds_irq_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/ctrl/pds_ctrl_pkg.sv
rtl/ctrl/pds_ctrl_page.sv
rtl/ctrl/pds_ctrl_switch.sv
rtl/ctrl/pds_ctrl_host.sv
rtl/ctrl/pds_ctrl.sv
rtl/ctrl/pds_ctx.sv
rtl/checkers/pds_hs_chk.sv
rtl/checkers/pds_ctrl_chk.sv
rtl/checkers/pds_ctrl_switch_chk.sv
rtl/checkers/pds_ctx_chk.sv
dv/unit/ctrl/tb_pds_ctrl.sv
