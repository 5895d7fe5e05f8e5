# Grant-order linearizability of bank 0 with every requester and a free slot
# table, four channels at the small bank depth: unbounded (k-induction,
# k = 4), and a cover run of 50 cycles that reads a word after an insert and
# a scrub
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 50

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mlg_memory_order_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_order_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024
prep -top mlg_memory_order_fv
setundef -anyseq

[files]
mlg_memory_order_fv.sv
mlg_bank0_ports.svh
mlg_bank0_stages.svh
../../rtl/include/mlg_params.vh
../../rtl/mlg_memory.v
../../rtl/mlg_arbiter.v
../../rtl/mlg_bank.v
../../rtl/mlg_ram_1p.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
