rtl/common/pds_pkg.sv
rtl/common/pds_bundle_if.sv
rtl/common/pds_progwr_if.sv
rtl/macros/fakeram7_256x256.sv
rtl/common/pds_ram_prog.sv
rtl/common/pds_loop_end.sv
rtl/fetch/pds_fetch.sv
rtl/checkers/pds_fetch_chk.sv
dv/unit/fetch/tb_pds_fetch.sv
