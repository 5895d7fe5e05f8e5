# Bit conservation of the code packer for tiles of at most 99 words, with
# free pieces, ends and drops: unbounded (k-induction, k = 2) over one
# symbolic bit position, and a cover run of 110 cycles that reaches the
# last word of a 99-word tile carrying the watched bit. Assumed: one reset,
# pieces of 1 to 64 bits, and at most 3168 code bits per tile, so the cut
# is not covered.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 110

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang mlg_cmp_packer_bits_fv.sv mlg_cmp_packer.v --top mlg_cmp_packer_bits_fv
prep -top mlg_cmp_packer_bits_fv
setundef -undriven -anyseq

[files]
mlg_cmp_packer_bits_fv.sv
../../rtl/include/mlg_cmp_params.vh
../../rtl/mlg_cmp_packer.v
