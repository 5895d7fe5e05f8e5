// Unit test of mlg_host in the small build: one channel, 1,024 words per bank
`define TB_HOST_CHANNELS 1
`define TB_HOST_DEPTH 1024
`define TB_HOST_NAME "tb_host_one"
`include "tb_host.sv"
