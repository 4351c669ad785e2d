[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top pds_jacc_rd pds_pkg.sv pds_fp_pkg.sv pds_jacc_pkg.sv pds_jacc_cvt.sv gold/pds_jacc_rd.sv
prep -top pds_jacc_rd
flatten
memory_map
opt_clean
rename pds_jacc_rd gold
design -stash gold

read_slang --top pds_jacc_rd pds_pkg.sv pds_fp_pkg.sv pds_jacc_pkg.sv pds_jacc_cvt.sv gate/pds_jacc_rd.sv
prep -top pds_jacc_rd
flatten
memory_map
opt_clean
rename pds_jacc_rd gate
design -stash gate

# Every register of the readout is compared, including the control pipeline mapped from a memory.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff -shared gold/w:* gate/w:*
miter -equiv -flatten gold gate miter

read_verilog -formal m078_top.v
prep -top m078_top
flatten
setundef -undriven -anyseq

[files]
rtl/common/pds_pkg.sv
rtl/common/pds_fp_pkg.sv
rtl/jacc/pds_jacc_pkg.sv
rtl/jacc/pds_jacc_cvt.sv
gold/pds_jacc_rd.sv gold/pds_jacc_rd.sv
gate/pds_jacc_rd.sv gate/pds_jacc_rd.sv
m078_top.v
