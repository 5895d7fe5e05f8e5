rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
dv/lint/mlg_secded_lint.v
