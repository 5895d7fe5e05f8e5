# Channel service bound at bank 0 of the memory with the reset slot table,
# four channels and one (small build) at the small bank depth: unbounded
# (k-induction, k = 16), and a cover run of 58 cycles that meets both bounds
[tasks]
prove_four
prove_small
cover

[options]
prove_four: mode prove
prove_four: depth 16
prove_small: mode prove
prove_small: depth 16
cover: mode cover
cover: depth 58

[engines]
prove_four: smtbmc bitwuzla
prove_small: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_four: read_slang mlg_arbiter_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_arbiter_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024
prove_small: read_slang mlg_arbiter_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_arbiter_service_fv -G NUM_CHANNELS=1 -G BANK_DEPTH=1024
cover: read_slang mlg_arbiter_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_arbiter_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024
prep -top mlg_arbiter_service_fv
setundef -anyseq

[files]
mlg_arbiter_service_fv.sv
mlg_bank0_env.svh
../../rtl/include/mlg_params.vh
../../rtl/mlg_memory.v
../../rtl/mlg_arbiter.v
../../rtl/mlg_bank.v
../../rtl/mlg_ram_1p.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
