# Partition containment of every channel's lookups, inserts and clear writes
# on mlg_top with the test wrapper in place, two channels at the small bank
# depth: unbounded (k-induction, k = 3), and a cover run of 30 cycles that
# reaches a lookup and a clear write in a moved partition, an insert, a
# partition moved beside a working channel and one written through the
# boundary register
#
# Every pin is free. Cut points, free in every cycle: ingest, encoder,
# scorer, telemetry, the AXI window, the event and watchdog counters, the
# SRAM macros behind mlg_ram_1p and the SECDED encoders and decoders (free
# read data and error flags), the hasher's accumulators and round counter
# (its index mask stays), the row counter of the initial clear (the clear
# may end early), and every flip-flop clocked by wrck (any instruction,
# boundary register and W_SAFE select in any clk cycle). Host registers,
# learning control, clear engines, scrubber, arbiters, bank pipelines and
# the wrapper's clk side are the RTL.
#
# Assumptions: reset in the first cycle and no upsets; APB at the core
# keeps to the protocol (setup then access, access until PREADY, address,
# direction and write data held).
#
# The cover task writes its traces as witness files only, because writing
# VCD for this design adds about a minute.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mlg_top_contain_fv.sv mlg_top_contain_chk.sv mlg_ram_1p.v mlg_sync.v mlg_reset_sync.v mlg_tmr_copy.v mlg_tmr_reg.v mlg_prng_step.v mlg_ingest.v mlg_hasher.v mlg_enc_conv1.v mlg_enc_front.v mlg_enc_maps.v mlg_enc_weights.v mlg_enc_conv2.v mlg_encoder.v mlg_learn_aging.v mlg_learn.v mlg_top16.v mlg_scorer.v mlg_token_bucket.v mlg_packet_buffer.v mlg_telemetry.v mlg_clear_engine.v mlg_scrubber.v mlg_secded_enc.v mlg_secded_dec.v mlg_bank.v mlg_arbiter.v mlg_memory.v mlg_popcount.v mlg_sat_counters.v mlg_watchdog.v mlg_host_regs.v mlg_host_chregs.v mlg_host_encregs.v mlg_host_axi_bank.v mlg_host_axi.v mlg_host.v mlg_core.v mlg_wbr_cell.v mlg_wrapper_chain.v mlg_wrapper_wir.v mlg_wrapper_safe.v mlg_wrapper.v mlg_top.v --top mlg_top_contain_fv -G NUM_CHANNELS=2 -G BANK_DEPTH=1024 --blackboxed-module mlg_ingest --blackboxed-module mlg_encoder --blackboxed-module mlg_enc_front --blackboxed-module mlg_enc_maps --blackboxed-module mlg_enc_conv2 --blackboxed-module mlg_enc_weights --blackboxed-module mlg_scorer --blackboxed-module mlg_telemetry --blackboxed-module mlg_host_axi --blackboxed-module mlg_sat_counters --blackboxed-module mlg_watchdog --blackboxed-module mlg_ram_1p --blackboxed-module mlg_secded_enc --blackboxed-module mlg_secded_dec
prep -top mlg_top_contain_fv
cutpoint -blackbox
cutpoint w:*hsh_acc_r %ci1:+[Q] w:* %d
cutpoint w:*hsh_cycle_r %ci1:+[Q] w:* %d
cutpoint w:*scb_init_row_r %ci1:+[Q] w:* %d
cutpoint w:wrck %co1:+[CLK] w:* %d
setundef -anyseq

[files]
mlg_top_contain_fv.sv
mlg_top_contain_chk.sv
../../rtl/include/mlg_params.vh
../../rtl/include/mlg_regs.vh
../../rtl/mlg_ram_1p.v
../../rtl/mlg_sync.v
../../rtl/mlg_reset_sync.v
../../rtl/mlg_tmr_copy.v
../../rtl/mlg_tmr_reg.v
../../rtl/mlg_prng_step.v
../../rtl/mlg_ingest.v
../../rtl/mlg_hasher.v
../../rtl/mlg_enc_conv1.v
../../rtl/mlg_enc_front.v
../../rtl/mlg_enc_maps.v
../../rtl/mlg_enc_weights.v
../../rtl/mlg_enc_conv2.v
../../rtl/mlg_encoder.v
../../rtl/mlg_learn_aging.v
../../rtl/mlg_learn.v
../../rtl/mlg_top16.v
../../rtl/mlg_scorer.v
../../rtl/mlg_token_bucket.v
../../rtl/mlg_packet_buffer.v
../../rtl/mlg_telemetry.v
../../rtl/mlg_clear_engine.v
../../rtl/mlg_scrubber.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
../../rtl/mlg_bank.v
../../rtl/mlg_arbiter.v
../../rtl/mlg_memory.v
../../rtl/mlg_popcount.v
../../rtl/mlg_sat_counters.v
../../rtl/mlg_watchdog.v
../../rtl/mlg_host_regs.v
../../rtl/mlg_host_chregs.v
../../rtl/mlg_host_encregs.v
../../rtl/mlg_host_axi_bank.v
../../rtl/mlg_host_axi.v
../../rtl/mlg_host.v
../../rtl/mlg_core.v
../../rtl/mlg_wbr_cell.v
../../rtl/mlg_wrapper_chain.v
../../rtl/mlg_wrapper_wir.v
../../rtl/mlg_wrapper_safe.v
../../rtl/mlg_wrapper.v
../../rtl/mlg_top.v
