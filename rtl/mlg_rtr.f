+incdir+rtl/include
rtl/mlg_sync.v
rtl/mlg_reset_sync.v
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_sat_counters.v
rtl/mlg_popcount.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_ram_2p.v
rtl/mlg_rtr_ingest.v
rtl/mlg_rtr_queue.v
rtl/mlg_rtr_walk.v
rtl/mlg_rtr_sched.v
rtl/mlg_rtr_output.v
rtl/mlg_rtr_host_regs.v
rtl/mlg_rtr_host.v
rtl/mlg_rtr_core.v
rtl/mlg_wbr_cell.v
rtl/mlg_wrapper_chain.v
rtl/mlg_wrapper_wir.v
rtl/mlg_wrapper_safe.v
rtl/mlg_rtr_wrapper.v
rtl/mlg_rtr_top.v
