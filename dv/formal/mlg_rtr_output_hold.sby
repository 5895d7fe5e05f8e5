# Hold of the presented word at one router output, one input ring, with the
# scheduler's choice, the queue's poisoned flags, ring data, slot phase,
# W_SAFE, enable, hold-off limit and ready free: unbounded (k-induction, k =
# 4). rout_tvalid does not fall and rout_tdata, rout_tuser and rout_tlast do
# not change while rout_tvalid is high and rout_tready low, through a flush
# and a disable. The cover run of 24 cycles holds a word across a flush and
# across a disable until it is accepted. Cut: the scheduler and the ring,
# whose signals are free. Assumed: one reset and no upset in the copies of
# the TMR registers, the output register among them, which is the real
# triplicated register here.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang mlg_rtr_output_hold_fv.sv mlg_rtr_output.v mlg_secded_enc.v mlg_secded_dec.v mlg_tmr_reg.v mlg_tmr_copy.v -I . --top mlg_rtr_output_hold_fv
prep -top mlg_rtr_output_hold_fv
setundef -undriven -anyseq

[files]
mlg_rtr_output_hold_fv.sv
../../rtl/include/mlg_rtr_params.vh
../../rtl/mlg_rtr_output.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_tmr_copy.v
