+incdir+rtl/include
rtl/dma/mnt_dma_rd.v
dv/formal/sim_dma_rd.sv
