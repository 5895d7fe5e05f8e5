+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_rtr_sched.v
rtl/mlg_rtr_output.v
rtl/mlg_rtr_walk.v
dv/assert/mlg_rtr_sched_chk.sv
dv/assert/mlg_rtr_output_chk.sv
dv/assert/mlg_rtr_walk_chk.sv
dv/assert/mlg_rtr_props_chk.sv
