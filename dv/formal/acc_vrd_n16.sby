[options]
mode prove
depth 10
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -G N=16 --top fv_acc_vrd mnt_acc_vrd.v fv_acc_vrd.sv
prep -top fv_acc_vrd

[files]
rtl/include/mnt_regs.vh
rtl/acc/mnt_acc_vrd.v
dv/formal/fv_acc_vrd.sv
