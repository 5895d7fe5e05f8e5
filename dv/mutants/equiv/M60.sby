# Mutant M60, an unused input slot's queue index, beside its scheduler with
# two inputs (small build) and three (unit test)
[tasks]
bmc_two
bmc_three
cover

[options]
bmc_two: mode bmc
bmc_two: depth 24
bmc_three: mode bmc
bmc_three: depth 24
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
bmc_two: read_slang -G RTR_INPUTS=2 mlg_mutant_sched_fv.sv mlg_rtr_sched.v mlg_rtr_sched_mutant.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_mutant_sched_fv
cover: read_slang -G RTR_INPUTS=2 mlg_mutant_sched_fv.sv mlg_rtr_sched.v mlg_rtr_sched_mutant.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_mutant_sched_fv
bmc_three: read_slang -G RTR_INPUTS=3 mlg_mutant_sched_fv.sv mlg_rtr_sched.v mlg_rtr_sched_mutant.v mlg_tmr_reg.v mlg_tmr_copy.v --top mlg_mutant_sched_fv
prep -top mlg_mutant_sched_fv
setundef -anyseq

[files]
mlg_mutant_sched_fv.sv
mlg_rtr_sched.v
mlg_rtr_sched_mutant.v
../rtl/mlg_tmr_reg.v
../rtl/mlg_tmr_copy.v
mlg_rtr_params.vh
