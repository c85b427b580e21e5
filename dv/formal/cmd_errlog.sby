[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top fv_cmd_errlog mnt_ram_1r1w.v mnt_cmd_errlog.v fv_cmd_errlog.sv
prep -top fv_cmd_errlog

[files]
rtl/include/mnt_params.vh
rtl/include/mnt_regs.vh
rtl/common/mnt_ram_1r1w.v
rtl/cmd/mnt_cmd_errlog.v
dv/formal/fv_cmd_errlog.sv
