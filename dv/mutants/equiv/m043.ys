# Host control and the DMA together, because host control is the only reader of the DMA's
# register read data. Every register and named wire of the two copies is matched by name, except
# the read data registers of both modules and the wires between them, which differ after a
# write or an unmapped read. They are compared through the wrapper's dma_read_data_o and the
# host's AXI4-Lite read data. equiv_induct has no base case, which m043_base.sby checks.
read_slang rtl/common/pds_pkg.sv rtl/ctrl/pds_ctrl_pkg.sv rtl/common/pds_regbus_if.sv rtl/common/pds_progwr_if.sv rtl/common/pds_dbg_if.sv rtl/common/pds_dmactl_if.sv rtl/common/pds_cfg_if.sv rtl/common/pds_irq_if.sv rtl/common/pds_vmport_if.sv rtl/common/pds_fifo.sv rtl/dma/pds_dma_own.sv rtl/dma/pds_dma_channel.sv rtl/dma/pds_dma_rd.sv rtl/dma/pds_dma_wr.sv rtl/dma/pds_dma_vm.sv gold/pds_dma.sv rtl/ctrl/pds_ctrl_host.sv m043_wrap.sv --top m043_wrap
prep -top m043_wrap
flatten
memory_map
opt_clean
rename -hide w:u_dma.rdata_q w:u_host.rdata_q w:u_host.finish_data w:dma_regs.rdata
rename m043_wrap gold
design -stash gold

read_slang rtl/common/pds_pkg.sv rtl/ctrl/pds_ctrl_pkg.sv rtl/common/pds_regbus_if.sv rtl/common/pds_progwr_if.sv rtl/common/pds_dbg_if.sv rtl/common/pds_dmactl_if.sv rtl/common/pds_cfg_if.sv rtl/common/pds_irq_if.sv rtl/common/pds_vmport_if.sv rtl/common/pds_fifo.sv rtl/dma/pds_dma_own.sv rtl/dma/pds_dma_channel.sv rtl/dma/pds_dma_rd.sv rtl/dma/pds_dma_wr.sv rtl/dma/pds_dma_vm.sv gate/pds_dma.sv rtl/ctrl/pds_ctrl_host.sv m043_wrap.sv --top m043_wrap
prep -top m043_wrap
flatten
memory_map
opt_clean
rename -hide w:u_dma.rdata_q w:u_host.rdata_q w:u_host.finish_data w:dma_regs.rdata
rename m043_wrap gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
