+incdir+rtl/include
rtl/common/mnt_ram_1r1w.v
rtl/dma/mnt_dma_wr.v
rtl/dma/mnt_dma_wr_par.v
rtl/dma/mnt_dma_split_par.v
rtl/dma/mnt_dma_wd_check.v
rtl/dma/mnt_dma_vote.v
dv/formal/sim_dma_wr.sv
