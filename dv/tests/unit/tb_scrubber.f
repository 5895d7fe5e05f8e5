+incdir+rtl/include
rtl/mlg_clear_engine.v
rtl/mlg_scrubber.v
dv/assert/mlg_scrubber_chk.sv
dv/assert/mlg_formal_props_chk.sv
