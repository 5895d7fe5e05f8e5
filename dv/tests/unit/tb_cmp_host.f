+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_sat_counters.v
rtl/mlg_popcount.v
rtl/mlg_cmp_host.v
dv/assert/mlg_cmp_host_chk.sv
