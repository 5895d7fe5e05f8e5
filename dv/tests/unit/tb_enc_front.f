+incdir+rtl/include
rtl/mlg_ram_1p.v
rtl/mlg_enc_conv1.v
rtl/mlg_enc_front.v
rtl/mlg_enc_maps.v
dv/assert/mlg_enc_front_chk.sv
