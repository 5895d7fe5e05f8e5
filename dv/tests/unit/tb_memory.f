+incdir+rtl/include
rtl/mlg_ram_1p.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_bank.v
rtl/mlg_arbiter.v
rtl/mlg_memory.v
dv/assert/mlg_arbiter_chk.sv
dv/assert/mlg_memory_chk.sv
dv/assert/mlg_formal_props_chk.sv
