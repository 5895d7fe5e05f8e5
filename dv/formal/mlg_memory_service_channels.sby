# Channel service bound at bank 0 of the memory with any slot table whose
# owners have their slots at least three apart, four channels at the small
# bank depth: unbounded (k-induction with helper invariants, k = 20). The
# cover run meets 2G + 1 and 4G + 1 for channel 0 with a fixed table that
# gives it four slots, G = 4.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=0 -G HELPERS=1
cover: read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=0 -G HELPERS=0 -G FREE_TABLE=0 -G FIXED_TABLE=64'h2150432015403210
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
