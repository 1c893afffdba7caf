read_slang --ignore-assertions -D SYNTHESIS --top bnt_proof_bitrev {design}/rtl/bnt_pkg.sv {design}/rtl/common/bnt_fifo.sv {design}/rtl/seq/bnt_seq_bitrev.sv {design}/mutants/proofs/bnt_proof_bitrev.sv
