read_slang --ignore-assertions -D SYNTHESIS --top bnt_proof_queue {design}/rtl/bnt_pkg.sv {design}/rtl/csr/bnt_perf_counter.sv {design}/rtl/csr/bnt_csr.sv {design}/rtl/cmdq/bnt_cmd_queue.sv {design}/mutants/proofs/bnt_proof_queue.sv
