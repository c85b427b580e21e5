rtl/acc/mnt_acc_chk.sv
rtl/acc/mnt_acc_lane_chk.sv
rtl/act/mnt_act_chk.sv
rtl/array/mnt_array_chk.sv
rtl/array/mnt_array_idle_chk.sv
rtl/cmd/mnt_cmd_chk.sv
rtl/cmd/mnt_cmd_csr_chk.sv
rtl/cmd/mnt_cmd_bound_chk.sv
rtl/dma/mnt_dma_chk.sv
rtl/out/mnt_out_chk.sv
rtl/out/mnt_out_wr_chk.sv
rtl/rck/mnt_rck_chk.sv
rtl/wgt/mnt_wgt_chk.sv
