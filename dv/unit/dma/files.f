rtl/common/pds_pkg.sv
rtl/common/pds_regbus_if.sv
rtl/common/pds_dmactl_if.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_vmport_if.sv
rtl/common/pds_irq_if.sv
rtl/common/pds_fifo.sv
rtl/dma/pds_dma_own.sv
rtl/dma/pds_dma_channel.sv
rtl/dma/pds_dma_rd.sv
rtl/dma/pds_dma_wr.sv
rtl/dma/pds_dma_vm.sv
rtl/dma/pds_dma.sv
rtl/checkers/pds_hs_chk.sv
rtl/checkers/pds_fifo_chk.sv
rtl/checkers/pds_common_bind.sv
rtl/checkers/pds_dma_chk.sv
dv/unit/dma/tb_pds_dma.sv
