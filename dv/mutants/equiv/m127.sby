[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ctrl_wrap -G MASK_IDLE_RESPONSE=1 pds_pkg.sv pds_ctrl_pkg.sv pds_runctl_if.sv pds_progwr_if.sv pds_vmport_if.sv pds_regbus_if.sv pds_dbg_if.sv pds_irq_if.sv pds_cfg_load_if.sv pds_ctrl_switch.sv pds_ctrl_page.sv gold/pds_ctrl_host.sv pds_ctrl.sv ctrl_wrap.sv
prep -top ctrl_wrap
flatten
memory_map
opt_clean
rename ctrl_wrap gold
design -stash gold

read_slang --top ctrl_wrap -G MASK_IDLE_RESPONSE=1 pds_pkg.sv pds_ctrl_pkg.sv pds_runctl_if.sv pds_progwr_if.sv pds_vmport_if.sv pds_regbus_if.sv pds_dbg_if.sv pds_irq_if.sv pds_cfg_load_if.sv pds_ctrl_switch.sv pds_ctrl_page.sv gate/pds_ctrl_host.sv pds_ctrl.sv ctrl_wrap.sv
prep -top ctrl_wrap
flatten
memory_map
opt_clean
rename ctrl_wrap gate
design -stash gate

# Memories are mapped to registers above, so that every register is compared except the
# response registers, which are compared through the response fields while valid is high.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff -shared gold/w:* gold/w:u_dut.u_host.resp_q gold/w:u_dut.u_host.rdata_q %u %d gate/w:* gate/w:u_dut.u_host.resp_q gate/w:u_dut.u_host.rdata_q %u %d
miter -equiv -flatten -make_outputs gold gate miter

read_verilog -formal m127_top.v
prep -top m127_top
flatten
setundef -undriven -anyseq

[files]
rtl/common/pds_pkg.sv
rtl/ctrl/pds_ctrl_pkg.sv
rtl/common/pds_runctl_if.sv
rtl/common/pds_progwr_if.sv
rtl/common/pds_vmport_if.sv
rtl/common/pds_regbus_if.sv
rtl/common/pds_dbg_if.sv
rtl/common/pds_irq_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/ctrl/pds_ctrl_switch.sv
rtl/ctrl/pds_ctrl_page.sv
rtl/ctrl/pds_ctrl.sv
gold/pds_ctrl_host.sv gold/pds_ctrl_host.sv
gate/pds_ctrl_host.sv gate/pds_ctrl_host.sv
ctrl_wrap.sv
m127_top.v
