+incdir+rtl/include
rtl/mlg_tmr_copy.v
rtl/mlg_tmr_reg.v
rtl/mlg_secded_enc.v
rtl/mlg_secded_dec.v
rtl/mlg_ram_2p.v
rtl/mlg_cmp_queue.v
rtl/mlg_cmp_send.v
rtl/mlg_cmp_packet.v
dv/assert/mlg_ram_2p_chk.sv
dv/assert/mlg_cmp_packet_chk.sv
