+incdir+rtl/include
rtl/mlg_ingest.v
rtl/mlg_watchdog.v
dv/assert/mlg_ingest_chk.sv
