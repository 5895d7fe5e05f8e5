rtl/mlg_rtr_ingest.v
rtl/mlg_rtr_queue.v
rtl/mlg_popcount.v
