# The unpacker is combinational, so its outputs are compared with no unrolling. half_i is a free
# input here, although the FMA slot ties it low wherever WIDEN is 0.
read_slang rtl/vfma/pds_vfma_lzc.sv gold/pds_vfma_unpack.sv m146_wrap.sv --top m146_wrap
prep -top m146_wrap
flatten
rename -hide w:u_*
rename m146_wrap gold
design -stash gold

read_slang rtl/vfma/pds_vfma_lzc.sv gate/pds_vfma_unpack.sv m146_wrap.sv --top m146_wrap
prep -top m146_wrap
flatten
rename -hide w:u_*
rename m146_wrap gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
