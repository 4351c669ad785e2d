[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ctrl_wrap -G MASK_READ_WRITES=1 pds_pkg.sv pds_ctrl_pkg.sv pds_runctl_if.sv pds_progwr_if.sv pds_vmport_if.sv pds_regbus_if.sv pds_dbg_if.sv pds_irq_if.sv pds_cfg_load_if.sv pds_ctrl_switch.sv pds_ctrl_page.sv gold/pds_ctrl_host.sv pds_ctrl.sv ctrl_wrap.sv
prep -top ctrl_wrap
flatten
memory_map
opt_clean
rename ctrl_wrap gold
design -stash gold

read_slang --top ctrl_wrap -G MASK_READ_WRITES=1 pds_pkg.sv pds_ctrl_pkg.sv pds_runctl_if.sv pds_progwr_if.sv pds_vmport_if.sv pds_regbus_if.sv pds_dbg_if.sv pds_irq_if.sv pds_cfg_load_if.sv pds_ctrl_switch.sv pds_ctrl_page.sv gate/pds_ctrl_host.sv pds_ctrl.sv ctrl_wrap.sv
prep -top ctrl_wrap
flatten
memory_map
opt_clean
rename ctrl_wrap gate
design -stash gate

# Memories are mapped to registers above, so that every register is compared except the
# strobes, which are compared while the transaction is a write, and the bus write data,
# which is compared at the ports while they write.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff -shared gold/w:* gold/w:u_dut.u_host.wstrb_q gold/w:u_dut.u_host.bus_wdata_q %u %d gate/w:* gate/w:u_dut.u_host.wstrb_q gate/w:u_dut.u_host.bus_wdata_q %u %d
miter -equiv -flatten -make_outputs gold gate miter

read_verilog -formal m048_top.v
prep -top m048_top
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
m048_top.v
