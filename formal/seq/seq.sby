[tasks]
owners
any_slot

[options]
mode bmc
owners: depth 20
any_slot: depth 16

[engines]
smtbmc bitwuzla

[script]
owners: read_slang --ignore-assertions --top bnt_seq_formal bnt_pkg.sv bnt_fifo.sv bnt_seq_bitrev.sv bnt_seq_fourstep_req.sv bnt_seq_fourstep_batches.sv bnt_seq_fourstep.sv bnt_seq_first_error.sv bnt_seq_resident.sv bnt_seq.sv bnt_seq_formal.sv
any_slot: read_slang --ignore-assertions --top bnt_seq_formal -G ANY_SLOT=1 bnt_pkg.sv bnt_fifo.sv bnt_seq_bitrev.sv bnt_seq_fourstep_req.sv bnt_seq_fourstep_batches.sv bnt_seq_fourstep.sv bnt_seq_first_error.sv bnt_seq_resident.sv bnt_seq.sv bnt_seq_formal.sv
read_verilog -formal -sv bnt_seq_formal_check.sv
prep -top bnt_seq_formal_check

[files]
../../rtl/bnt_pkg.sv
../../rtl/common/bnt_fifo.sv
../../rtl/seq/bnt_seq_bitrev.sv
../../rtl/seq/bnt_seq_fourstep_req.sv
../../rtl/seq/bnt_seq_fourstep_batches.sv
../../rtl/seq/bnt_seq_fourstep.sv
../../rtl/seq/bnt_seq_first_error.sv
../../rtl/seq/bnt_seq_resident.sv
../../rtl/seq/bnt_seq.sv
bnt_seq_formal.sv
bnt_seq_formal_check.sv
