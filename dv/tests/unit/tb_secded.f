rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
