# Order of the code words through the packet unit at rings of 4 and 8 words
# and a tile limit of 2 words, with free packer words and ends under the
# admission contract and free downstream ready: unbounded (k-induction,
# k = 2, with the lemmas of the proof file), and a cover run of 26 cycles at
# the ring of 4 words that sends the watched word as its tile's second code
# word and sends a word of the third lap, written over two earlier words at
# its address. Cut: the ring array, which answers reads of the watched
# address with its word and every other read with free data, so upsets are
# not modelled. Assumed: one reset, admissions only after a cycle with room,
# words and ends only of admitted tiles, and at most 2 words per tile. The
# three copies of each TMR register are merged into one, as they load the
# same value at every edge and leave the reset of the first cycle equal. The
# cover run cuts the header fields, the CRC and the sequence counts, which
# reach only the packet's data and not its control, to get to the third lap
# in time.
[tasks]
prove_ring4 prove
prove_ring8 prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 26

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_ring8: read_slang -G RING_ADDR_W=3 mlg_cmp_ring_order_fv.sv mlg_cmp_packet.v mlg_cmp_queue.v mlg_cmp_send.v mlg_secded_enc.v mlg_secded_dec.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_cmp_ring_order_fv
~prove_ring8: read_slang -G RING_ADDR_W=2 mlg_cmp_ring_order_fv.sv mlg_cmp_packet.v mlg_cmp_queue.v mlg_cmp_send.v mlg_secded_enc.v mlg_secded_dec.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_cmp_ring_order_fv
prep -top mlg_cmp_ring_order_fv
flatten
setattr -unset keep c:*u_copy* w:*copy_q_r*
opt_merge -share_all c:*u_copy*
cover: cutpoint c:$driver$u_packet.u_send.pkt_crc_r c:$driver$u_packet.u_send.pkt_ctx_desc_r c:$driver$u_packet.u_send.pkt_ctx_bits_r
cover: cutpoint c:$driver$u_packet.u_send.pkt_ctx_crc_r c:$driver$u_packet.u_send.pkt_s1_word_r c:$driver$u_packet.u_send.pkt_s2_word_r
cover: cutpoint c:$driver$u_packet.u_send.g_seq[*].u_seq.u_copy* c:u_packet.u_queue.pkt_entry_data_r c:u_packet.u_queue.pkt_entry_parity_r
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
mlg_cmp_ring_order_fv.sv
../../rtl/include/mlg_cmp_params.vh
../../rtl/mlg_cmp_packet.v
../../rtl/mlg_cmp_queue.v
../../rtl/mlg_cmp_send.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_tmr_copy.v
