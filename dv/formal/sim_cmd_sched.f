+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/cmd/mnt_cmd_pq_par.v
rtl/cmd/mnt_cmd_pq.v
rtl/cmd/mnt_cmd_retry.v
rtl/cmd/mnt_cmd_nest.v
rtl/cmd/mnt_cmd_nest_par.v
rtl/cmd/mnt_cmd_sched.v
rtl/cmd/mnt_cmd_accept.v
rtl/cmd/mnt_cmd_bank_par.v
rtl/cmd/mnt_cmd_bank.v
rtl/cmd/mnt_cmd_bound.v
dv/formal/fv_cmd_sched_units.sv
dv/formal/sim_cmd_sched.sv
