# Channel service bound at bank 0 of the memory with any slot table whose
# owners have their slots at least three apart, four channels at the small
# bank depth: unbounded (k-induction with helper invariants, k = 20)
[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=0 -G HELPERS=1
prep -top mlg_memory_service_fv
setundef -anyseq

[files]
mlg_memory_service_fv.sv
mlg_bank0_env.svh
../../rtl/include/mlg_params.vh
../../rtl/mlg_memory.v
../../rtl/mlg_arbiter.v
../../rtl/mlg_bank.v
../../rtl/mlg_ram_1p.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
