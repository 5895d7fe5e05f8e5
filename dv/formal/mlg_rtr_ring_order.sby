# Ring words of one router input through one output, with the real ingest,
# queue, scheduler and output at a ring of 4 ring words (RING_ADDR_W = 2) and
# MAX_WORDS of 2 to 4: bounded (BMC, 18 cycles). The queue leaves reset empty
# with its ring pointers and indices at any place, so the bound covers
# packets that run past the end of the ring in both laps of the pointers'
# wrap bit. A watched ring word is never overwritten with other data while
# its packet is open or queued, its entry stays valid until the packet has
# left, no packet starts that was not queued, and the packet leaves as the
# one that starts after those queued ahead of it, whole, in order and with
# the watched pair at its place. The two reach runs expect counterexamples in
# which the watched pair's second word leaves behind another packet (step
# 16), and in which a packet whose ring words run past the end of the ring,
# while its pointers go from their second lap to the first, leaves with the
# watched word after the end (step 17). Cut: the ring array, which answers
# reads of the watched address with its word and every other read with the
# all-zero word, the SECDED units, replaced by stand-ins that find no error,
# and the walk, replaced by its port arbitration. Assumed: one reset, no
# upsets (the TMR registers are replaced by one copy each), an empty route
# table, MAX_WORDS and QUANTUM constant with QUANTUM at least MAX_WORDS, and
# the output enabled with the flush off.
[tasks]
bmc
reach_order
reach_reuse

[options]
bmc: mode bmc
bmc: depth 18
reach_order: mode bmc
reach_order: depth 18
reach_order: expect fail
reach_reuse: mode bmc
reach_reuse: depth 18
reach_reuse: expect fail

[engines]
bmc: abc bmc3
reach_order: abc bmc3
reach_reuse: abc bmc3

[script]
bmc: read_slang mlg_rtr_ring_order_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_rtr_sched.v mlg_rtr_output.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_ring_order_fv -G RING_ADDR_W=2
reach_order: read_slang mlg_rtr_ring_order_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_rtr_sched.v mlg_rtr_output.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_ring_order_fv -G RING_ADDR_W=2 -G REACH=1
reach_reuse: read_slang mlg_rtr_ring_order_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_rtr_sched.v mlg_rtr_output.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_ring_order_fv -G RING_ADDR_W=2 -G REACH=2
prep -top mlg_rtr_ring_order_fv
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
mlg_rtr_ring_order_fv.sv
mlg_tmr_reg_fault_free.sv
../../rtl/include/mlg_rtr_params.vh
../../rtl/mlg_rtr_ingest.v
../../rtl/mlg_rtr_queue.v
../../rtl/mlg_rtr_sched.v
../../rtl/mlg_rtr_output.v
../../rtl/mlg_popcount.v
