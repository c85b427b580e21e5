[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_dma_rd mnt_dma_rd.v mnt_dma_rd_par.v mnt_dma_split_par.v fv_dma_rd.sv
prep -top fv_dma_rd

[files]
rtl/include/mnt_params.vh
rtl/dma/mnt_dma_rd.v
rtl/dma/mnt_dma_rd_par.v
rtl/dma/mnt_dma_split_par.v
dv/formal/fv_dma_rd.sv
