+incdir+rtl/include
-f rtl/mlg_cmp.f
dv/assert/mlg_cmp_coder_chk.sv
dv/assert/mlg_cmp_packer_chk.sv
