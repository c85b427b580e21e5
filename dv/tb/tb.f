+incdir+rtl/include
+incdir+dv/tb
-f rtl/mnt_top.f
-f rtl/mnt_chk.f
dv/tb/mnt_tb_if.sv
dv/tb/mnt_tb_pkg.sv
dv/tb/mnt_tb_inject.sv
dv/tb/mnt_tb_cov.sv
dv/tb/tb_mnt_top.sv
