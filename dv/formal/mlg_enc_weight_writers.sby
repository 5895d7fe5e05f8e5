# Host row writes against the fill and the write-back in the conv2 weight
# memory of one channel, one symbolic row with upsets of up to two bits on
# its reads: unbounded (k-induction, k = 4), and a cover run of 90 cycles
# that drops a queued write-back at a host WRITE and at a FILL. Cut: the SRAM
# array, whose reads the harness answers, and the SECDED read decoder, whose
# outcome on the watched row is assumed as specified and free on the other
# rows. Assumed: one reset, the host and conv2 keep the rules of the
# register block.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 90

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mlg_enc_weight_writers_fv.sv mlg_enc_weights.v mlg_secded_enc.v mlg_prng_step.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_ram_1p.v --top mlg_enc_weight_writers_fv
prep -top mlg_enc_weight_writers_fv
delete t:$mem_v2 c:u_weights.u_weight_ram.mem %i
setundef -undriven -anyseq

[files]
mlg_enc_weight_writers_fv.sv
../../rtl/include/mlg_params.vh
../../rtl/mlg_enc_weights.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_prng_step.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_tmr_copy.v
../../rtl/mlg_ram_1p.v
