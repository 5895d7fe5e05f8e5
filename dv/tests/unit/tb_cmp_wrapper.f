+incdir+rtl/include
rtl/mlg_sync.v
rtl/mlg_reset_sync.v
rtl/mlg_wbr_cell.v
rtl/mlg_wrapper_chain.v
rtl/mlg_wrapper_wir.v
rtl/mlg_wrapper_safe.v
rtl/mlg_cmp_wrapper.v
dv/assert/mlg_cmp_wrapper_chk.sv
