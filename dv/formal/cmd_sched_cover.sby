[options]
mode cover
depth 24
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_cmd_sched mnt_ram_1r1w.v mnt_cmd_pq_par.v mnt_cmd_pq.v mnt_cmd_retry.v mnt_cmd_nest.v mnt_cmd_nest_par.v mnt_cmd_sched.v mnt_cmd_accept.v mnt_cmd_bank_par.v mnt_cmd_bank.v mnt_cmd_bound.v fv_cmd_sched_units.sv fv_cmd_sched.sv
prep -top fv_cmd_sched

[files]
rtl/include/mnt_params.vh
rtl/include/mnt_regs.vh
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
dv/formal/fv_cmd_sched.sv
