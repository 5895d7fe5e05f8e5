rtl/mlg_ram_2p.v
dv/assert/mlg_ram_2p_chk.sv
