# Service bound of every requester at bank 0 of the memory with any legal
# slot table, four channels at the small bank depth: the channels, the
# scrubber and the host, each unbounded (PDR). Held out of make formal (see
# the known issues).
[tasks]
channels
scrubber
host

[options]
mode prove

[engines]
abc pdr

[script]
channels: read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=0 -G HELPERS=0
scrubber: read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=1 -G HELPERS=0
host: read_slang mlg_memory_service_fv.sv mlg_memory.v mlg_arbiter.v mlg_bank.v mlg_ram_1p.v mlg_secded_enc.v mlg_secded_dec.v --top mlg_memory_service_fv -G NUM_CHANNELS=4 -G BANK_DEPTH=1024 -G CHECK=2 -G HELPERS=0
prep -top mlg_memory_service_fv
setundef -anyseq

[files]
mlg_memory_service_fv.sv
../../rtl/include/mlg_params.vh
../../rtl/mlg_memory.v
../../rtl/mlg_arbiter.v
../../rtl/mlg_bank.v
../../rtl/mlg_ram_1p.v
../../rtl/mlg_secded_enc.v
../../rtl/mlg_secded_dec.v
