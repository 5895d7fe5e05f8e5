# Pooled-map order of one channel's encoder at frame widths of 1 to 3 tiles,
# with free pixel timing, aborts, disables and downstream ready: unbounded
# (PDR) in two steps, first the conv2 tile lemmas with the overrun rule and
# then the map order of one symbolic word assuming them, and a cover run of
# 360 cycles (BMC on the negated corner, expected to fail, with the witness
# left in AIGER form) that reaches conv2 reading a finished row's word.
# Cut: the front end, replaced by free map writes that keep its contract
# (words of the row being taken or of the row that ended in the last 16
# cycles, each word once and only after the pixel that completes it, within
# 16 cycles of that pixel), the map and weight SRAM arrays, whose read data
# is free, and the host weight commands, tied off. Assumed: one reset, legal
# ingest frames as the encoder counts them, the width locked while enabled,
# and the enable refused while the weight memory is busy.
[tasks]
lemmas
prove
cover

[options]
lemmas: mode prove
prove: mode prove
cover: mode bmc
cover: depth 360
cover: expect fail
cover: aigsmt none

[engines]
lemmas: abc pdr
prove: abc pdr
cover: abc bmc3

[script]
lemmas: read_slang -D FV_LEMMAS_ONLY mlg_enc_maps_order_fv.sv mlg_encoder.v mlg_enc_maps.v mlg_enc_conv2.v mlg_enc_weights.v mlg_secded_enc.v mlg_secded_dec.v mlg_prng_step.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_ram_1p.v --top mlg_enc_maps_order_fv
prove: read_slang -D FV_ASSUME_LEMMAS mlg_enc_maps_order_fv.sv mlg_encoder.v mlg_enc_maps.v mlg_enc_conv2.v mlg_enc_weights.v mlg_secded_enc.v mlg_secded_dec.v mlg_prng_step.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_ram_1p.v --top mlg_enc_maps_order_fv
cover: read_slang -D FV_ASSUME_LEMMAS -D FV_LEMMAS_ONLY -D FV_REACH -D FV_REACH_READ mlg_enc_maps_order_fv.sv mlg_encoder.v mlg_enc_maps.v mlg_enc_conv2.v mlg_enc_weights.v mlg_secded_enc.v mlg_secded_dec.v mlg_prng_step.v mlg_tmr_reg.v mlg_tmr_copy.v mlg_ram_1p.v --top mlg_enc_maps_order_fv
prep -top mlg_enc_maps_order_fv
delete t:$mem_v2 c:u_encoder.u_maps.u_map_ram.mem c:u_encoder.u_weights.u_weight_ram.mem %u %i
setundef -undriven -anyseq

[files]
mlg_enc_maps_order_fv.sv
../../rtl/include/mlg_params.vh
../../rtl/mlg_encoder.v
../../rtl/mlg_enc_maps.v
../../rtl/mlg_enc_conv2.v
../../rtl/mlg_enc_weights.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
../../rtl/mlg_prng_step.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_tmr_copy.v
../../rtl/mlg_ram_1p.v
