rtl/common/pds_pkg.sv
rtl/decode/pds_decode_pkg.sv
rtl/common/pds_bundle_if.sv
rtl/common/pds_progwr_if.sv
rtl/common/pds_sissue_if.sv
rtl/common/pds_vissue_if.sv
rtl/common/pds_vrf_rd_if.sv
rtl/common/pds_lsu_status_if.sv
rtl/common/pds_runctl_if.sv
rtl/common/pds_trace_if.sv
rtl/common/pds_jacc_status_if.sv
rtl/macros/fakeram7_256x256.sv
rtl/common/pds_ram_prog.sv
rtl/common/pds_loop_end.sv
rtl/fetch/pds_fetch.sv
rtl/decode/pds_decode_bundle.sv
rtl/decode/pds_decode_hold.sv
rtl/decode/pds_decode.sv
rtl/checkers/pds_fetch_chk.sv
rtl/checkers/pds_decode_chk.sv
dv/unit/fetch/tb_pds_front.sv
