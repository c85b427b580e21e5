+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/cmd/mnt_cmd_retry.v
rtl/cmd/mnt_cmd_sched.v
dv/formal/sim_cmd_sched.sv
