+incdir+rtl/include
+incdir+dv/tb
-f rtl/mnt_top.f
dv/tb/mnt_tb_if.sv
dv/tb/mnt_tb_pkg.sv
dv/tb/tb_mnt_top.sv
