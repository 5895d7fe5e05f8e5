+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_cmp_gamma.v
rtl/mlg_cmp_cost.v
rtl/mlg_cmp_select.v
rtl/mlg_cmp_store.v
rtl/mlg_cmp_form.v
rtl/mlg_cmp_coder.v
rtl/mlg_cmp_packer.v
dv/assert/mlg_cmp_coder_chk.sv
dv/assert/mlg_cmp_packer_chk.sv
