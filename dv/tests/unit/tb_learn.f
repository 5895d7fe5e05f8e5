+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_learn_aging.v
rtl/mlg_learn.v
dv/assert/mlg_learn_chk.sv
dv/assert/mlg_formal_props_chk.sv
