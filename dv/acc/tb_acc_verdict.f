+incdir+rtl/include
+incdir+dv/acc
rtl/acc/mnt_acc_vrd.v
dv/acc/tb_mnt_acc_verdict.sv
