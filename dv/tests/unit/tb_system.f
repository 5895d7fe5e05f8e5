+incdir+rtl/include
rtl/mlg_ram_1p.v
rtl/mlg_sync.v
rtl/mlg_reset_sync.v
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_prng_step.v
rtl/mlg_ingest.v
rtl/mlg_hasher.v
rtl/mlg_enc_conv1.v
rtl/mlg_enc_front.v
rtl/mlg_enc_maps.v
rtl/mlg_enc_weights.v
rtl/mlg_enc_conv2.v
rtl/mlg_encoder.v
rtl/mlg_learn_aging.v
rtl/mlg_learn.v
rtl/mlg_top16.v
rtl/mlg_scorer.v
rtl/mlg_token_bucket.v
rtl/mlg_packet_buffer.v
rtl/mlg_telemetry.v
rtl/mlg_clear_engine.v
rtl/mlg_scrubber.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_bank.v
rtl/mlg_arbiter.v
rtl/mlg_memory.v
rtl/mlg_popcount.v
rtl/mlg_sat_counters.v
rtl/mlg_watchdog.v
rtl/mlg_host_regs.v
rtl/mlg_host_chregs.v
rtl/mlg_host_encregs.v
rtl/mlg_host_axi_bank.v
rtl/mlg_host_axi.v
rtl/mlg_host.v
rtl/mlg_core.v
rtl/mlg_wbr_cell.v
rtl/mlg_wrapper_chain.v
rtl/mlg_wrapper_wir.v
rtl/mlg_wrapper_safe.v
rtl/mlg_wrapper.v
rtl/mlg_top.v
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
rtl/mlg_cmp_host.v
rtl/mlg_cmp_core.v
rtl/mlg_cmp_wrapper.v
rtl/mlg_cmp_top.v
rtl/mlg_rtr_ingest.v
rtl/mlg_rtr_queue.v
rtl/mlg_rtr_walk.v
rtl/mlg_rtr_sched.v
rtl/mlg_rtr_output.v
rtl/mlg_rtr_host_regs.v
rtl/mlg_rtr_host.v
rtl/mlg_rtr_core.v
rtl/mlg_rtr_wrapper.v
rtl/mlg_rtr_top.v
dv/assert/mlg_arbiter_chk.sv
dv/assert/mlg_enc_conv2_chk.sv
dv/assert/mlg_enc_front_chk.sv
dv/assert/mlg_enc_props_chk.sv
dv/assert/mlg_enc_weights_chk.sv
dv/assert/mlg_encoder_chk.sv
dv/assert/mlg_formal_props_chk.sv
dv/assert/mlg_hasher_chk.sv
dv/assert/mlg_host_chk.sv
dv/assert/mlg_ingest_chk.sv
dv/assert/mlg_learn_chk.sv
dv/assert/mlg_memory_chk.sv
dv/assert/mlg_scorer_chk.sv
dv/assert/mlg_scrubber_chk.sv
dv/assert/mlg_telemetry_chk.sv
dv/assert/mlg_wrapper_chk.sv
dv/assert/mlg_cmp_coder_chk.sv
dv/assert/mlg_cmp_host_chk.sv
dv/assert/mlg_cmp_ingest_chk.sv
dv/assert/mlg_cmp_packer_chk.sv
dv/assert/mlg_cmp_packet_chk.sv
dv/assert/mlg_cmp_wrapper_chk.sv
dv/assert/mlg_ram_2p_chk.sv
dv/assert/mlg_rtr_host_chk.sv
dv/assert/mlg_rtr_ingest_chk.sv
dv/assert/mlg_rtr_output_chk.sv
dv/assert/mlg_rtr_props_chk.sv
dv/assert/mlg_rtr_queue_chk.sv
dv/assert/mlg_rtr_sched_chk.sv
dv/assert/mlg_rtr_walk_chk.sv
dv/assert/mlg_rtr_wrapper_chk.sv
