[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top m090_wrap pds_pkg.sv pds_decode_pkg.sv pds_bundle_if.sv pds_sissue_if.sv pds_vissue_if.sv pds_vrf_rd_if.sv pds_lsu_status_if.sv pds_runctl_if.sv pds_trace_if.sv pds_jacc_status_if.sv pds_loop_end.sv pds_decode_hold.sv pds_decode_bundle.sv gold/pds_decode.sv m090_wrap.sv
prep -top m090_wrap
flatten
memory_map
opt_clean
rename m090_wrap gold
design -stash gold

read_slang --top m090_wrap pds_pkg.sv pds_decode_pkg.sv pds_bundle_if.sv pds_sissue_if.sv pds_vissue_if.sv pds_vrf_rd_if.sv pds_lsu_status_if.sv pds_runctl_if.sv pds_trace_if.sv pds_jacc_status_if.sv pds_loop_end.sv pds_decode_hold.sv pds_decode_bundle.sv gate/pds_decode.sv m090_wrap.sv
prep -top m090_wrap
flatten
memory_map
opt_clean
rename m090_wrap gate
design -stash gate

# Memories are mapped to registers above, so that every register is compared except the step
# flag, which is compared through step_live_o while a kernel runs.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff -shared gold/w:* gold/w:u_dut.step_q %d gate/w:* gate/w:u_dut.step_q %d
miter -equiv -flatten gold gate miter

read_verilog -formal m090_top.v
prep -top m090_top
flatten
setundef -undriven -anyseq

[files]
rtl/common/pds_pkg.sv
rtl/decode/pds_decode_pkg.sv
rtl/common/pds_bundle_if.sv
rtl/common/pds_sissue_if.sv
rtl/common/pds_vissue_if.sv
rtl/common/pds_vrf_rd_if.sv
rtl/common/pds_lsu_status_if.sv
rtl/common/pds_runctl_if.sv
rtl/common/pds_trace_if.sv
rtl/common/pds_jacc_status_if.sv
rtl/common/pds_loop_end.sv
rtl/decode/pds_decode_hold.sv
rtl/decode/pds_decode_bundle.sv
gold/pds_decode.sv gold/pds_decode.sv
gate/pds_decode.sv gate/pds_decode.sv
m090_wrap.sv
m090_top.v
