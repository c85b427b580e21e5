[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top fv_cmd_queue mnt_ram_1r1w.v mnt_cmd_queue.v fv_cmd_queue.sv
prep -top fv_cmd_queue

[files]
rtl/include/mnt_params.vh
rtl/include/mnt_regs.vh
rtl/common/mnt_ram_1r1w.v
rtl/cmd/mnt_cmd_queue.v
dv/formal/fv_cmd_queue.sv
