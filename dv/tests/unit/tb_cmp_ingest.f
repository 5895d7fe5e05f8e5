+incdir+rtl/include
rtl/mlg_cmp_ingest.v
rtl/mlg_cmp_predict.v
dv/assert/mlg_cmp_ingest_chk.sv
