# Mutant M58, the unused output slot's read address, beside its walk in
# the small build, the only one with that slot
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
