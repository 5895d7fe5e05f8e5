# No false absence of a live inserted signature, one channel of the small
# build in any band, with host writes and a second channel's lookups, inserts
# and clears outside the partition at the same bank, against a memory that
# follows the ordering rules: unbounded (k-induction, k = 8), and a cover run
# of 40 cycles that reaches the checks
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang mlg_learn_presence_fv.sv mlg_learn.v mlg_learn_aging.v mlg_clear_engine.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_learn_presence_fv -G BANK_DEPTH=1024
prep -top mlg_learn_presence_fv
setundef -anyseq

[files]
mlg_learn_presence_fv.sv
mlg_learn_channel.svh
mlg_learn_clear_checks.svh
../../rtl/include/mlg_params.vh
../../rtl/mlg_learn.v
../../rtl/mlg_learn_aging.v
../../rtl/mlg_clear_engine.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_tmr_copy.v
