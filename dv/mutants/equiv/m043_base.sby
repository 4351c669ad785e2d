[options]
mode bmc
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top m043_wrap pds_pkg.sv pds_ctrl_pkg.sv pds_regbus_if.sv pds_progwr_if.sv pds_dbg_if.sv pds_dmactl_if.sv pds_cfg_if.sv pds_irq_if.sv pds_vmport_if.sv pds_fifo.sv pds_dma_own.sv pds_dma_channel.sv pds_dma_rd.sv pds_dma_wr.sv pds_dma_vm.sv gold/pds_dma.sv pds_ctrl_host.sv m043_wrap.sv
prep -top m043_wrap
flatten
memory_map
opt_clean
rename m043_wrap gold
design -stash gold

read_slang --top m043_wrap pds_pkg.sv pds_ctrl_pkg.sv pds_regbus_if.sv pds_progwr_if.sv pds_dbg_if.sv pds_dmactl_if.sv pds_cfg_if.sv pds_irq_if.sv pds_vmport_if.sv pds_fifo.sv pds_dma_own.sv pds_dma_channel.sv pds_dma_rd.sv pds_dma_wr.sv pds_dma_vm.sv gate/pds_dma.sv pds_ctrl_host.sv m043_wrap.sv
prep -top m043_wrap
flatten
memory_map
opt_clean
rename m043_wrap gate
design -stash gate

# Base case of m043.ys. Every named wire that the equivalence script matches is compared in the
# first cycles after one common start, the two read data registers included in that start.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -shared gold/w:* gold/w:u_dma.rdata_q %d gold/w:u_host.rdata_q %d gold/w:u_host.finish_data %d gold/w:dma_regs.rdata %d gate/w:* gate/w:u_dma.rdata_q %d gate/w:u_host.rdata_q %d gate/w:u_host.finish_data %d gate/w:dma_regs.rdata %d
miter -equiv -flatten gold gate miter

cd miter
rename gold.u_dma.rdata_q gold_dma_rdata
rename gate.u_dma.rdata_q gate_dma_rdata
rename gold.u_host.rdata_q gold_host_rdata
rename gate.u_host.rdata_q gate_host_rdata
expose w:gold_dma_rdata w:gate_dma_rdata w:gold_host_rdata w:gate_host_rdata
cd ..

read_verilog -formal m043_base_top.v
prep -top m043_base_top
flatten
setundef -undriven -anyseq

[files]
rtl/common/pds_pkg.sv
rtl/ctrl/pds_ctrl_pkg.sv
rtl/common/pds_regbus_if.sv
rtl/common/pds_progwr_if.sv
rtl/common/pds_dbg_if.sv
rtl/common/pds_dmactl_if.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_irq_if.sv
rtl/common/pds_vmport_if.sv
rtl/common/pds_fifo.sv
rtl/dma/pds_dma_own.sv
rtl/dma/pds_dma_channel.sv
rtl/dma/pds_dma_rd.sv
rtl/dma/pds_dma_wr.sv
rtl/dma/pds_dma_vm.sv
gold/pds_dma.sv gold/pds_dma.sv
gate/pds_dma.sv gate/pds_dma.sv
rtl/ctrl/pds_ctrl_host.sv
m043_wrap.sv
m043_base_top.v
