bnt_pkg.sv
-F mont_mul.f
-F datapath.f
-F dma.f
-F twiddle.f
csr/bnt_perf_counter.sv
csr/bnt_csr.sv
cmdq/bnt_cmd_queue.sv
seq/bnt_seq_bitrev.sv
seq/bnt_seq_fourstep_req.sv
seq/bnt_seq_fourstep_batches.sv
seq/bnt_seq_fourstep.sv
seq/bnt_seq_first_error.sv
seq/bnt_seq_resident.sv
seq/bnt_seq.sv
bnt_top.sv
