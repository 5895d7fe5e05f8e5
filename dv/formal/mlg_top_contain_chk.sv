// Partition containment at the banks of mlg_top
//
// Every access of channel c checks against the partition registers of c in
// the same cycle: the grant of a lookup or insert at the request port, the
// grant of a clear write, and the read and the write at the SRAM port of an
// access that the bank pipeline carries for c.
module mlg_top_contain_chk #(
    parameter int NUM_CHANNELS = 2,
    parameter int BANK_ADDR_W  = 10
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                 NUM_CHANNELS*5-1:0] cfg_part_base,
    input logic [                 NUM_CHANNELS*3-1:0] cfg_part_size,
    input logic [                 NUM_CHANNELS*8-1:0] ch_req_valid,
    input logic [                 NUM_CHANNELS*8-1:0] ch_req_ready,
    input logic [     NUM_CHANNELS*8*BANK_ADDR_W-1:0] ch_req_row,
    input logic [                 NUM_CHANNELS*8-1:0] clr_req_valid,
    input logic [                 NUM_CHANNELS*8-1:0] clr_req_ready,
    input logic [     NUM_CHANNELS*8*BANK_ADDR_W-1:0] clr_req_row,
    input logic [                                7:0] ram_ce,
    input logic [                                7:0] ram_we,
    input logic [                  8*BANK_ADDR_W-1:0] ram_addr,
    input logic [                                7:0] read_valid,
    input logic [                              8*3-1:0] read_src,
    input logic [                              8*3-1:0] write_src
);

  localparam int NUM_BANKS = 8;
  localparam int UNIT_ROWS = 1024 / NUM_BANKS;

  function automatic logic in_partition(input logic [4:0] base, input logic [2:0] size,
                                        input logic [BANK_ADDR_W-1:0] row);
    logic [19:0] first;
    logic [19:0] last;
    first = 20'(base) * UNIT_ROWS;
    last  = first + (20'(UNIT_ROWS) << size);
    return 20'(row) >= first && 20'(row) < last;
  endfunction

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic [4:0] base;
    logic [2:0] size;
    assign base = cfg_part_base[c*5+:5];
    assign size = cfg_part_size[c*3+:3];

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      localparam int PORT = c * NUM_BANKS + b;
      logic [BANK_ADDR_W-1:0] lookup_row;
      logic [BANK_ADDR_W-1:0] clear_row;
      logic [BANK_ADDR_W-1:0] sram_row;
      logic lookup_grant;
      logic clear_grant;
      logic sram_read;
      logic sram_write;

      assign lookup_row = ch_req_row[PORT*BANK_ADDR_W+:BANK_ADDR_W];
      assign clear_row = clr_req_row[PORT*BANK_ADDR_W+:BANK_ADDR_W];
      assign sram_row = ram_addr[b*BANK_ADDR_W+:BANK_ADDR_W];
      assign lookup_grant = ch_req_valid[PORT] && ch_req_ready[PORT];
      assign clear_grant = clr_req_valid[PORT] && clr_req_ready[PORT];
      assign sram_read = ram_ce[b] && !ram_we[b] && read_valid[b] && read_src[b*3+:3] == c;
      assign sram_write = ram_ce[b] && ram_we[b] && write_src[b*3+:3] == c;

      always_comb begin
        if (rst_n) begin
          if (lookup_grant) assert (in_partition(base, size, lookup_row));
          if (clear_grant) assert (in_partition(base, size, clear_row));
          if (sram_read) assert (in_partition(base, size, sram_row));
          if (sram_write) assert (in_partition(base, size, sram_row));
        end
      end
    end
  end

endmodule
