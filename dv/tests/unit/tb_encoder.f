+incdir+rtl/include
rtl/mlg_ram_1p.v
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_prng_step.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_enc_conv1.v
rtl/mlg_enc_front.v
rtl/mlg_enc_maps.v
rtl/mlg_enc_weights.v
rtl/mlg_enc_conv2.v
rtl/mlg_encoder.v
dv/assert/mlg_enc_front_chk.sv
dv/assert/mlg_enc_conv2_chk.sv
dv/assert/mlg_enc_weights_chk.sv
dv/assert/mlg_enc_props_chk.sv
dv/assert/mlg_encoder_chk.sv
dv/model/tile_features.cpp
dv/tests/unit/tb_encoder_dpi.cpp
