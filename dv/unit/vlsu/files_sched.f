rtl/common/pds_pkg.sv
rtl/vlsu/pds_vlsu_pick.sv
rtl/vlsu/pds_vlsu_sched.sv
dv/unit/vlsu/tb_pds_vlsu_sched.sv
