+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/acc/mnt_acc.v
rtl/acc/mnt_acc_cmp.v
rtl/acc/mnt_acc_fix.v
rtl/acc/mnt_acc_lane.v
rtl/acc/mnt_acc_syn.v
rtl/acc/mnt_acc_vrd.v
dv/acc/tb_mnt_acc_abort.sv
