rtl/common/pds_pkg.sv
rtl/common/pds_cfg_if.sv
rtl/common/pds_agu_if.sv
rtl/common/pds_cfg_load_if.sv
rtl/agu/pds_agu_stream.sv
rtl/agu/pds_agu.sv
rtl/checkers/pds_agu_chk.sv
dv/unit/agu/tb_pds_agu.sv
