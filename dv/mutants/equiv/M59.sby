# Mutant M59, the default of the winning route's permit bit, beside its ingest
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
read_slang mlg_mutant_rtr_ingest_fv.sv mlg_rtr_ingest.v mlg_rtr_ingest_mutant.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_secded_enc.v mlg_popcount.v --top mlg_mutant_rtr_ingest_fv
prep -top mlg_mutant_rtr_ingest_fv
setundef -anyseq

[files]
mlg_mutant_rtr_ingest_fv.sv
mlg_rtr_ingest.v
mlg_rtr_ingest_mutant.v
../rtl/mlg_tmr_reg.v
../rtl/mlg_tmr_copy.v
../rtl/mlg_secded_enc.v
../rtl/mlg_popcount.v
mlg_rtr_params.vh
