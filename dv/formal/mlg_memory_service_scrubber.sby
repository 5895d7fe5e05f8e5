# Service bound of the scrubber at bank 0 of the memory with any slot table
# whose owners have their slots at least three apart, four channels at the
# small bank depth: unbounded (k-induction with helper invariants, k = 6).
# Assumed: no channel request or clear is for the scrubber's word and no
# channel RMW of it was granted in the four cycles before, and no request
# comes before the table is live. The cover run meets 2G + 1 for a scrub RMW
# and 2G + 6 for a clear with a fixed table that gives the scrubber G = 4.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 64

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
prove: read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=1 -G HELPERS=1
cover: read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=1 -G HELPERS=0 -G FREE_TABLE=0 -G FIXED_TABLE=64'h5432541054325410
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
