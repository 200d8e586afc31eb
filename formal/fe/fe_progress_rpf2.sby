# Bounded proof of 40 cycles from reset, with every weight equal and the merge
# share at its default or above. A port that becomes eligible within the bound
# is granted within WAIT_BOUND (8) cycles. Each port's held count equals its
# queue fill plus the input register, a captured request always finds room in
# the queue, and ready is high exactly while the running port has room.

[options]
mode bmc
depth 40

[engines]
# abc bmc3 reaches the depth in 0.8 CPU-seconds, bitwuzla took 84
abc bmc3

[script]
read_slang -G NUM_PORTS=2 -G RPF=1 --top chn_fe_formal chn_pkg.sv chn_fifo.sv chn_fe_port.sv chn_fe_share.sv chn_fe_arb.sv chn_fe.sv chn_fe_formal.sv
prep -top chn_fe_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/common/chn_fifo.sv
rtl/fe/chn_fe_port.sv
rtl/fe/chn_fe_share.sv
rtl/fe/chn_fe_arb.sv
rtl/fe/chn_fe.sv
formal/fe/chn_fe_formal.sv
