rtl/common/pds_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/common/pds_ram_vmcol.sv
rtl/common/pds_ram_prog.sv
dv/unit/ram/tb_pds_ram.sv
