read_slang --ignore-assertions -D SYNTHESIS --top bnt_proof_msm_dma {design}/rtl/bnt_pkg.sv {design}/rtl/common/bnt_fifo.sv {design}/rtl/common/bnt_ram_1r1w.sv {design}/rtl/dma/bnt_dma_pkg.sv {design}/rtl/msm/bnt_msm_pkg.sv {design}/rtl/msm/bnt_msm_dma.sv {design}/mutants/proofs/bnt_proof_msm_dma.sv
