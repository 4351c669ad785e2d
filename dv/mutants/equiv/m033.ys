read_slang rtl/common/pds_pkg.sv gold/pds_vlsu_port.sv m033_wrap.sv --top m033_wrap
prep -top m033_wrap
flatten
rename -hide w:u_* w:we
rename m033_wrap gold
design -stash gold

read_slang rtl/common/pds_pkg.sv gate/pds_vlsu_port.sv m033_wrap.sv --top m033_wrap
prep -top m033_wrap
flatten
rename -hide w:u_* w:we
rename m033_wrap gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
