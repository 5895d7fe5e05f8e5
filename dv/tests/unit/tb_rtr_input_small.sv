// Unit test of one router input in the small build
`define RTR_TB_SMALL
`include "tb_rtr_input.sv"
