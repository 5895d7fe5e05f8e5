+incdir+rtl/include
rtl/mlg_ram_1p.v
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_prng_step.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_enc_weights.v
dv/assert/mlg_enc_weights_chk.sv
dv/assert/mlg_enc_props_chk.sv
