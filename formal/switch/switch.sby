[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 400

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top pds_ctrl_switch_fv pds_pkg.sv pds_ctrl_switch.sv pds_ctrl_switch_fv.sv
prep -top pds_ctrl_switch_fv

[files]
../../rtl/common/pds_pkg.sv
../../rtl/ctrl/pds_ctrl_switch.sv
pds_ctrl_switch_fv.sv
