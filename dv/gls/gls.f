+incdir+rtl/include
+incdir+dv/tb
dv/gls/mnt_gls_ram_sp.v
dv/gls/mnt_gls_regfile.v
dv/gls/fakeram7_128x64.v
dv/gls/fakeram7_256x32.v
dv/gls/fakeram7_256x256.v
dv/gls/fakeram7_2048x39.v
dv/gls/fakeregfile_128x64.v
dv/gls/fakeregfile_32x46.v
dv/gls/mnt_tb_inject.sv
dv/tb/mnt_tb_if.sv
dv/tb/mnt_tb_pkg.sv
dv/tb/mnt_tb_cov.sv
dv/tb/tb_mnt_top.sv
