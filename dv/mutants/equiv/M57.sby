# Mutant M57, the walk's active flag set by reset, beside its walk, with
# the quiet cycles it relies on proved on the ingest and queue
[tasks]
equiv
window
cover_equiv
cover_window

[options]
equiv: mode bmc
equiv: depth 24
window: mode bmc
window: depth 8
cover_equiv: mode cover
cover_equiv: depth 12
cover_window: mode cover
cover_window: depth 8

[engines]
smtbmc bitwuzla

[script]
equiv: read_slang -G QUIET_CYCLES=4 -G ROW=57 mlg_mutant_walk_fv.sv mlg_rtr_walk.v mlg_rtr_walk_mutant.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_mutant_walk_fv
cover_equiv: read_slang -G QUIET_CYCLES=4 -G ROW=57 mlg_mutant_walk_fv.sv mlg_rtr_walk.v mlg_rtr_walk_mutant.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_mutant_walk_fv
window: read_slang mlg_mutant_m61_window_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_secded_enc.v mlg_popcount.v --top mlg_mutant_m61_window_fv
cover_window: read_slang mlg_mutant_m61_window_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_secded_enc.v mlg_popcount.v --top mlg_mutant_m61_window_fv
equiv: prep -top mlg_mutant_walk_fv
cover_equiv: prep -top mlg_mutant_walk_fv
window: prep -top mlg_mutant_m61_window_fv
cover_window: prep -top mlg_mutant_m61_window_fv
setundef -anyseq

[files]
mlg_mutant_walk_fv.sv
mlg_mutant_m61_window_fv.sv
mlg_rtr_walk.v
mlg_rtr_walk_mutant.v
mlg_rtr_ingest.v
mlg_rtr_queue.v
mlg_popcount.v
../rtl/mlg_tmr_reg.v
../rtl/mlg_tmr_copy.v
../rtl/mlg_secded_enc.v
../rtl/mlg_secded_dec.v
mlg_rtr_params.vh
