[options]
mode bmc
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang --top m033_wrap pds_pkg.sv gold/pds_vlsu_port.sv m033_wrap.sv
prep -top m033_wrap
flatten
memory_map
opt_clean
rename m033_wrap gold
design -stash gold

read_slang --top m033_wrap pds_pkg.sv gate/pds_vlsu_port.sv m033_wrap.sv
prep -top m033_wrap
flatten
memory_map
opt_clean
rename m033_wrap gate
design -stash gate

# Base case of m033.ys. The wires that the equivalence script matches (those of the wrapper
# except we) and every register are compared in the first cycles after one common start.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff -shared gold/w:* gate/w:*
expose -shared gold/w:* gold/w:u_* %d gold/w:we %d gate/w:* gate/w:u_* %d gate/w:we %d
miter -equiv -flatten gold gate miter

read_verilog -formal m033_base_top.v
prep -top m033_base_top
flatten
setundef -undriven -anyseq

[files]
rtl/common/pds_pkg.sv
gold/pds_vlsu_port.sv gold/pds_vlsu_port.sv
gate/pds_vlsu_port.sv gate/pds_vlsu_port.sv
m033_wrap.sv
m033_base_top.v
