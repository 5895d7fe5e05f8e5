+incdir+rtl/include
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
dv/assert/mlg_ram_2p_chk.sv
dv/assert/mlg_rtr_host_chk.sv
dv/assert/mlg_rtr_ingest_chk.sv
dv/assert/mlg_rtr_output_chk.sv
dv/assert/mlg_rtr_props_chk.sv
dv/assert/mlg_rtr_queue_chk.sv
dv/assert/mlg_rtr_sched_chk.sv
dv/assert/mlg_rtr_walk_chk.sv
