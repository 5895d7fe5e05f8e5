+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_popcount.v
rtl/mlg_sat_counters.v
rtl/mlg_watchdog.v
rtl/mlg_host_chregs.v
rtl/mlg_host_encregs.v
rtl/mlg_host_regs.v
rtl/mlg_host_axi_bank.v
rtl/mlg_host_axi.v
rtl/mlg_host.v
dv/assert/mlg_host_chk.sv
