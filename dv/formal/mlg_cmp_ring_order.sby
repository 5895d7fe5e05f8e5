# Order of the code words through the packet unit at a ring of 8 words and
# a tile limit of 2 words, with free packer words and ends under the
# admission contract and free downstream ready: bounded (BMC, 18 cycles),
# and a cover run of 18 cycles that sends the watched word as its tile's
# second code word. The bound reaches no reuse of a ring address by a later
# tile. Cut: the ring array, which answers reads of the watched address with
# its word and every other read with free data, so upsets are not modelled.
# Assumed: one reset, admissions only after a cycle with room, words and
# ends only of admitted tiles, and at most 2 words per tile.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 18

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang mlg_cmp_ring_order_fv.sv mlg_cmp_packet.v mlg_cmp_queue.v mlg_cmp_send.v mlg_secded_enc.v mlg_secded_dec.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_cmp_ring_order_fv
prep -top mlg_cmp_ring_order_fv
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
