+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/cmd/mnt_cmd_queue.v
dv/formal/sim_cmd_queue.sv
