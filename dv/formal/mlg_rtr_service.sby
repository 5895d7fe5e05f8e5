# Service bound of one router output over two inputs, each with its real
# queue, MAX_WORDS of 2 to 3 and a quantum from MAX_WORDS to 4, with the
# output enabled, the flush off and rout_tready high: bounded (BMC, 36
# cycles) for both inputs. From the cycle in which the input's turn ends with
# a packet waiting, or in which a packet reaches its queue while the other
# input's turn runs, the first word of its oldest waiting packet is presented
# within the specified B = 7 + 4 (M + M mod 2) + W + floor(W / 3) cycles, W
# being QUANTUM + MAX_WORDS - 1 of the other input and M the larger
# MAX_WORDS. The reach run, at MAX_WORDS 3 and quantum 4 (B = 31), expects a
# counterexample with a wait of 12 cycles or more. Cut: the
# ingests, replaced by free packet ends for the output with a length from 2
# to MAX_WORDS and a place in the queue, the rings, whose reads return zero
# because no timing depends on the data, the SECDED units, replaced by
# stand-ins that find no error, and the walk. Assumed: one reset, no upsets (the TMR registers are replaced
# by one copy each), and MAX_WORDS and QUANTUM constant.
[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 36
reach: mode bmc
reach: depth 36
reach: expect fail

[engines]
bmc: abc bmc3
reach: abc bmc3

[script]
bmc: read_slang mlg_rtr_service_fv.sv mlg_rtr_queue.v mlg_rtr_sched.v mlg_rtr_output.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_service_fv
reach: read_slang mlg_rtr_service_fv.sv mlg_rtr_queue.v mlg_rtr_sched.v mlg_rtr_output.v mlg_popcount.v mlg_tmr_reg_fault_free.sv -I . --top mlg_rtr_service_fv -G REACH=1 -G SLACK=19
prep -top mlg_rtr_service_fv
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
mlg_rtr_service_fv.sv
mlg_tmr_reg_fault_free.sv
../../rtl/include/mlg_rtr_params.vh
../../rtl/mlg_rtr_queue.v
../../rtl/mlg_rtr_sched.v
../../rtl/mlg_rtr_output.v
../../rtl/mlg_popcount.v
