+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/cmd/mnt_cmd_errlog.v
dv/formal/sim_cmd_errlog.sv
