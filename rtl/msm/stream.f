../dma/bnt_dma_pkg.sv
bnt_msm_dma.sv
bnt_msm_loader.sv
bnt_msm_recoder.sv
