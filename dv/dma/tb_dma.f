+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/dma/mnt_dma_rd.v
rtl/dma/mnt_dma_wr.v
rtl/dma/mnt_dma_rd_par.v
rtl/dma/mnt_dma_wr_par.v
rtl/dma/mnt_dma_split_par.v
rtl/dma/mnt_dma_wd_check.v
rtl/dma/mnt_dma_vote.v
rtl/dma/mnt_dma.v
rtl/dma/mnt_dma_chk.sv
dv/dma/tb_dma_pkg.sv
dv/dma/tb_mnt_dma.sv
