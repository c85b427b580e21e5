[options]
mode bmc
depth 9
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D BOUNDED --top fv_dma_wr mnt_ram_1r1w.v mnt_dma_wr.v mnt_dma_wr_par.v mnt_dma_split_par.v mnt_dma_wd_check.v mnt_dma_vote.v fv_dma_wr.sv
prep -top fv_dma_wr

[files]
rtl/include/mnt_params.vh
rtl/common/mnt_ram_1r1w.v
rtl/dma/mnt_dma_wr.v
rtl/dma/mnt_dma_wr_par.v
rtl/dma/mnt_dma_split_par.v
rtl/dma/mnt_dma_wd_check.v
rtl/dma/mnt_dma_vote.v
dv/formal/fv_dma_wr.sv
