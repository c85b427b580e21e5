+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/common/mnt_ram_sp.v
rtl/common/mnt_rst_sync.v
rtl/cmd/mnt_cmd.v
rtl/cmd/mnt_cmd_accept.v
rtl/cmd/mnt_cmd_bank.v
rtl/cmd/mnt_cmd_bank_par.v
rtl/cmd/mnt_cmd_bound.v
rtl/cmd/mnt_cmd_cfg_par.v
rtl/cmd/mnt_cmd_csr.v
rtl/cmd/mnt_cmd_desc.v
rtl/cmd/mnt_cmd_errlog.v
rtl/cmd/mnt_cmd_queue.v
rtl/cmd/mnt_cmd_pq.v
rtl/cmd/mnt_cmd_pq_par.v
rtl/cmd/mnt_cmd_retry.v
rtl/cmd/mnt_cmd_nest.v
rtl/cmd/mnt_cmd_nest_par.v
rtl/cmd/mnt_cmd_sched.v
rtl/dma/mnt_dma.v
rtl/dma/mnt_dma_rd.v
rtl/dma/mnt_dma_wr.v
rtl/dma/mnt_dma_rd_par.v
rtl/dma/mnt_dma_wr_par.v
rtl/dma/mnt_dma_split_par.v
rtl/dma/mnt_dma_wd_check.v
rtl/dma/mnt_dma_vote.v
rtl/act/mnt_act.v
rtl/act/mnt_act_cfg.v
rtl/act/mnt_act_isum.v
rtl/act/mnt_act_job.v
rtl/act/mnt_act_load.v
rtl/act/mnt_act_mul.v
rtl/act/mnt_act_seq.v
rtl/act/mnt_act_skew.v
rtl/act/mnt_act_sp.v
rtl/act/mnt_act_walk.v
rtl/wgt/mnt_wgt.v
rtl/wgt/mnt_wgt_filt_chain.v
rtl/wgt/mnt_wgt_poschk.v
rtl/wgt/mnt_wgt_filt_tree.v
rtl/wgt/mnt_wgt_rowchk.v
rtl/rck/mnt_rck.v
rtl/array/mnt_array.v
rtl/array/mnt_array_cell.v
rtl/array/mnt_array_ck_cell.v
rtl/array/mnt_array_exit.v
rtl/array/mnt_array_seq.v
rtl/array/mnt_array_side.v
rtl/array/mnt_array_tag.v
rtl/acc/mnt_acc.v
rtl/acc/mnt_acc_cmp.v
rtl/acc/mnt_acc_fix.v
rtl/acc/mnt_acc_lane.v
rtl/acc/mnt_acc_syn.v
rtl/acc/mnt_acc_vrd.v
rtl/out/mnt_out.v
rtl/out/mnt_out_beat_check.v
rtl/out/mnt_out_cap_code.v
rtl/out/mnt_out_fifo.v
rtl/out/mnt_out_lane.v
rtl/out/mnt_out_lane_check.v
rtl/out/mnt_out_param.v
rtl/out/mnt_out_param_code.v
rtl/out/mnt_out_qlane.v
rtl/out/mnt_out_recheck.v
rtl/out/mnt_out_residue.v
rtl/out/mnt_out_walk.v
rtl/out/mnt_out_walk_code.v
rtl/out/mnt_out_wr.v
rtl/out/mnt_out_wtrack.v
rtl/top/mnt_top.v
