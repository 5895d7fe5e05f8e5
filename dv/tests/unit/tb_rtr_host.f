+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_sat_counters.v
rtl/mlg_popcount.v
rtl/mlg_rtr_host_regs.v
rtl/mlg_rtr_host.v
dv/assert/mlg_rtr_host_chk.sv
