rtl/common/pds_pkg.sv
rtl/common/pds_fifo.sv
rtl/checkers/pds_hs_chk.sv
rtl/checkers/pds_fifo_chk.sv
rtl/checkers/pds_common_bind.sv
dv/unit/fifo/tb_pds_fifo.sv
