rtl/mlg_sync.v
rtl/mlg_reset_sync.v
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_sat_counters.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_ram_2p.v
rtl/mlg_cmp_ingest.v
rtl/mlg_cmp_predict.v
rtl/mlg_cmp_gamma.v
rtl/mlg_cmp_cost.v
rtl/mlg_cmp_select.v
rtl/mlg_cmp_store.v
rtl/mlg_cmp_form.v
rtl/mlg_cmp_coder.v
rtl/mlg_cmp_packer.v
rtl/mlg_cmp_queue.v
rtl/mlg_cmp_send.v
rtl/mlg_cmp_packet.v
rtl/mlg_popcount.v
rtl/mlg_cmp_host.v
rtl/mlg_cmp_core.v
rtl/mlg_wbr_cell.v
rtl/mlg_wrapper_chain.v
rtl/mlg_wrapper_wir.v
rtl/mlg_wrapper_safe.v
rtl/mlg_cmp_wrapper.v
rtl/mlg_cmp_top.v
