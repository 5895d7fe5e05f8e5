# Mutant M58 against the walk it was taken from, in the small build, the
# only one with an unused output slot. The bmc task compares the two walks
# for 24 cycles with resets free after the first, and the cover task shows
# walk reads in the unused slot's phase, where the mutated address would
# be chosen if its read enable were not tied low.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -G RTR_OUTPUTS=1 -G RTR_RING_ADDR_W=8 mlg_mutant_walk_fv.sv mlg_rtr_walk.v mlg_rtr_walk_mutant.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_mutant_walk_fv
prep -top mlg_mutant_walk_fv
setundef -anyseq

[files]
mlg_mutant_walk_fv.sv
mlg_rtr_walk.v
mlg_rtr_walk_mutant.v
../rtl/mlg_secded_enc.v
../rtl/mlg_secded_dec.v
mlg_rtr_params.vh
