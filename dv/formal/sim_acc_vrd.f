+incdir+rtl/include
+incdir+dv/acc
rtl/acc/mnt_acc_vrd.v
dv/formal/sim_acc_vrd.sv
