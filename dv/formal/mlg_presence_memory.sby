# No false absence of a live inserted signature through the real memory:
# learning control and clear engine of one channel in one band against
# mlg_memory with its arbiters and banks at the small bank depth, with a
# second channel, the scrubber and the host as free requesters of bank 0 and
# a slot table that may change every cycle: unbounded (k-induction, k = 8),
# and a cover run of 40 cycles that reaches the check in the shadow word
# after a swap and a host write of the watched word while the insert lives.
# Assumed: one reset, the watched word starts cleared, no scrubber clear
# while the channel is enabled, the second channel outside the partition, no
# upsets. The SRAM arrays of banks 1 to 7, which only clear
# writes reach, are removed, and their read data is left free.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mlg_presence_memory_fv.sv mlg_learn.v mlg_learn_aging.v mlg_clear_engine.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_presence_memory_fv -G NUM_CHANNELS=2 -G BANK_DEPTH=1024
prep -top mlg_presence_memory_fv
delete t:$mem_v2 c:u_memory.g_bank?[1234567]?.u_bank.u_*_ram.mem %i
setundef -undriven -anyseq

[files]
mlg_presence_memory_fv.sv
mlg_learn_channel.svh
mlg_learn_clear_checks.svh
mlg_bank0_ports.svh
mlg_bank0_stages.svh
../../rtl/include/mlg_params.vh
../../rtl/mlg_learn.v
../../rtl/mlg_learn_aging.v
../../rtl/mlg_clear_engine.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_tmr_copy.v
../../rtl/mlg_memory.v
../../rtl/mlg_arbiter.v
../../rtl/mlg_bank.v
../../rtl/mlg_ram_1p.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
