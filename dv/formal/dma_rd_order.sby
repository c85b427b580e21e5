[options]
mode bmc
depth 10
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D BOUNDED --top fv_dma_rd mnt_dma_rd.v fv_dma_rd.sv
prep -top fv_dma_rd

[files]
rtl/include/mnt_params.vh
rtl/dma/mnt_dma_rd.v
dv/formal/fv_dma_rd.sv
