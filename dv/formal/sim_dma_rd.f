+incdir+rtl/include
rtl/dma/mnt_dma_rd.v
rtl/dma/mnt_dma_rd_par.v
rtl/dma/mnt_dma_split_par.v
dv/formal/sim_dma_rd.sv
