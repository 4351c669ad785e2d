[tasks]
depth4
depth2

[options]
mode prove
timeout 400

[engines]
abc pdr

[script]
depth4: read_slang --top pds_fifo_fv -G DEPTH=4 pds_fifo.sv pds_fifo_fv.sv
depth2: read_slang --top pds_fifo_fv -G DEPTH=2 pds_fifo.sv pds_fifo_fv.sv
prep -top pds_fifo_fv

[files]
../../rtl/common/pds_fifo.sv
pds_fifo_fv.sv
