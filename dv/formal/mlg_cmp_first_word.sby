# First-word latency of the packet unit with free packer words and ends,
# admissions and downstream ready: unbounded (PDR), and a cover run of 20
# cycles that presents a first word exactly at the bound. A good end that
# finds the queue empty and nothing being sent has its first word presented
# no later than 6 cycles after its edge while pkt_tready is high. Cut: the
# ring array, whose read data is free. Assumed: one reset.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mlg_cmp_first_word_fv.sv mlg_cmp_packet.v mlg_cmp_queue.v mlg_cmp_send.v mlg_secded_enc.v mlg_secded_dec.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_cmp_first_word_fv
prep -top mlg_cmp_first_word_fv
setundef -undriven -anyseq

[files]
mlg_cmp_first_word_fv.sv
../../rtl/include/mlg_cmp_params.vh
../../rtl/mlg_cmp_packet.v
../../rtl/mlg_cmp_queue.v
../../rtl/mlg_cmp_send.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_tmr_copy.v
