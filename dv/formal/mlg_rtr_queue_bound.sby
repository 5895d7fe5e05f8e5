# Places and release time of one router input's queue, with the real ingest
# and queue, two outputs and a ring of 256 ring words. The places task proves
# unbounded (k-induction, k = 4, with the helper invariants of the proof
# file) that valid and reserved entries never exceed 16. The release task
# proves unbounded (k-induction with helper invariants, k = 6) that a watched
# entry leaves within 16 cycles once it and every older entry are done for
# both outputs, and that while an output stays closed the entry is marked
# done for it within 16 cycles unless that output has taken it. In that task
# and in the two reach runs the ingest is cut to free packet ends that keep
# the places bound proved by the first task. Each reach run expects a
# counterexample that meets its bound exactly with a full queue (BMC, 34
# cycles, found at step 32). Cut: the outputs, schedulers, walk and ring,
# whose signals are free. Assumed: one reset, no upsets (the TMR registers
# are replaced by one copy each), MAX_WORDS from 2 to 256 and changed only
# while the input is disabled and empty, and done marks only for entries that
# the output has taken and not yet finished.
[tasks]
places
release
reach_release
reach_sweep

[options]
places: mode prove
places: depth 4
release: mode prove
release: depth 6
reach_release: mode bmc
reach_release: depth 34
reach_release: expect fail
reach_sweep: mode bmc
reach_sweep: depth 34
reach_sweep: expect fail

[engines]
places: smtbmc yices
release: smtbmc yices
reach_release: abc bmc3
reach_sweep: abc bmc3

[script]
places: read_slang mlg_rtr_queue_bound_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_secded_enc.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_queue_bound_fv -G RELEASE=0
release: read_slang mlg_rtr_queue_bound_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_secded_enc.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_queue_bound_fv -G INGEST=0
reach_release: read_slang mlg_rtr_queue_bound_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_secded_enc.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_queue_bound_fv -G INGEST=0 -G HELPERS=0 -G REACH=1
reach_sweep: read_slang mlg_rtr_queue_bound_fv.sv mlg_rtr_ingest.v mlg_rtr_queue.v mlg_secded_enc.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_queue_bound_fv -G INGEST=0 -G HELPERS=0 -G REACH=2
prep -top mlg_rtr_queue_bound_fv
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
mlg_rtr_queue_bound_fv.sv
mlg_tmr_reg_fault_free.sv
../../rtl/include/mlg_rtr_params.vh
../../rtl/mlg_rtr_ingest.v
../../rtl/mlg_rtr_queue.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_popcount.v
