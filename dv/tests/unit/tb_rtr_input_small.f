+incdir+dv/tests/unit
+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_secded_enc.v
rtl/mlg_popcount.v
rtl/mlg_rtr_ingest.v
rtl/mlg_rtr_queue.v
dv/assert/mlg_rtr_ingest_chk.sv
dv/assert/mlg_rtr_queue_chk.sv
dv/assert/mlg_rtr_props_chk.sv
