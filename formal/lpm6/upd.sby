# Round robin of the IPv6 update processor at the reduced build's 2 VRFs and
# queue depth 4, proved for every depth by PDR. The harness gives the delta
# decision and the allocator charge their fixed latencies (5 and 8 cycles).
# A VRF whose queue holds a command is picked before any other VRF is picked
# twice, and within 40 counted cycles (2 VRFs of one 20-cycle decision each,
# stalls of the status stream not counted). A bounded run with the status
# stream never stalled reached 38. A command that enters behind q commands of
# its VRF (q at most 3) is therefore decided within (q + 1) x 40 such cycles.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top chn_lpm6_upd_formal chn_pkg.sv chn_lpm6_pkg.sv chn_delta_pkg.sv chn_fifo.sv chn_cmd_check.sv chn_cmd_parse.sv chn_lpm6_cmd_parse.sv chn_upd_proc.sv chn_lpm6_formal_pkg.sv chn_lpm6_rr_count.sv chn_lpm6_upd_formal.sv
prep -top chn_lpm6_upd_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/update/chn_delta_pkg.sv
rtl/common/chn_fifo.sv
rtl/update/chn_cmd_check.sv
rtl/update/chn_cmd_parse.sv
rtl/lpm6/chn_lpm6_cmd_parse.sv
rtl/update/chn_upd_proc.sv
rtl/chk/chn_lpm6_formal_pkg.sv
rtl/chk/chn_lpm6_rr_count.sv
formal/lpm6/chn_lpm6_upd_formal.sv
