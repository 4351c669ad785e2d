[tasks]
own
cover

[options]
mode bmc
own: depth 9
cover: mode cover
cover: depth 13
timeout 600

[engines]
smtbmc bitwuzla

[script]
own: read_slang --top pds_dma_fv -G CHECKS=3 pds_pkg.sv pds_regbus_if.sv pds_dmactl_if.sv pds_cfg_if.sv pds_vmport_if.sv pds_irq_if.sv pds_fifo.sv pds_dma_own.sv pds_dma_channel.sv pds_dma_rd.sv pds_dma_wr.sv pds_dma_vm.sv pds_dma.sv pds_dma_fv.sv
cover: read_slang --top pds_dma_fv -G CHECKS=3 pds_pkg.sv pds_regbus_if.sv pds_dmactl_if.sv pds_cfg_if.sv pds_vmport_if.sv pds_irq_if.sv pds_fifo.sv pds_dma_own.sv pds_dma_channel.sv pds_dma_rd.sv pds_dma_wr.sv pds_dma_vm.sv pds_dma.sv pds_dma_fv.sv
prep -flatten -top pds_dma_fv
memory_map
opt_dff -sat
wreduce
opt -fast

[files]
../../rtl/common/pds_pkg.sv
../../rtl/common/pds_regbus_if.sv
../../rtl/common/pds_dmactl_if.sv
../../rtl/common/pds_cfg_if.sv
../../rtl/common/pds_vmport_if.sv
../../rtl/common/pds_irq_if.sv
../../rtl/common/pds_fifo.sv
../../rtl/dma/pds_dma_own.sv
../../rtl/dma/pds_dma_channel.sv
../../rtl/dma/pds_dma_rd.sv
../../rtl/dma/pds_dma_wr.sv
../../rtl/dma/pds_dma_vm.sv
../../rtl/dma/pds_dma.sv
pds_dma_fv.sv
