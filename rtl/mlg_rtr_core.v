// Router core. Each input has an ingest, a packet queue, a ring of two-port
// SRAM and the walk that owns the ring's ports, and each output has a
// scheduler and an output unit. Output o gets the ring read ports in the
// cycles where the slot phase equals o, and the walk takes the rest. Buses
// put output o's signal for input i at o * IN + i when an output drives it,
// and at i * OUT + o when a queue does.
module mlg_rtr_core #(
    parameter RTR_INPUTS      = 4,
    parameter RTR_OUTPUTS     = 2,
    parameter RTR_RING_ADDR_W = 9
) (
    clk,
    rst_n,
    rin_tdata,
    rin_tuser,
    rin_tlast,
    rin_tvalid,
    rin_tready,
    rout_tdata,
    rout_tuser,
    rout_tlast,
    rout_tvalid,
    rout_tready,
    apb_paddr,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_error,
    irq_event,
    wrp_force
);

  `include "mlg_rtr_params.vh"
  `include "mlg_rtr_regs.vh"

  localparam IN = RTR_INPUTS;
  localparam OUT = RTR_OUTPUTS;
  localparam AW = RTR_RING_ADDR_W;
  localparam RING_DEPTH = 1 << AW;
  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = 4;
  localparam APB_PROT_W = 3;
  localparam QI_W = RTR_QUEUE_INDEX_W;
  localparam LEN_W = RTR_LENGTH_W;
  localparam FIX_W = 8;
  localparam DEST_W = RTR_MAX_OUTPUTS;
  localparam PERMIT_W = RTR_MAX_INPUTS;
  localparam PAIR_COUNT_W = 2;

  input wire clk;
  input wire rst_n;

  // Packet inputs and outputs
  input wire [IN*RTR_WORD_W-1:0] rin_tdata;
  input wire [IN-1:0] rin_tuser;
  input wire [IN-1:0] rin_tlast;
  input wire [IN-1:0] rin_tvalid;
  output wire [IN-1:0] rin_tready;
  output wire [OUT*RTR_WORD_W-1:0] rout_tdata;
  output wire [OUT*RTR_OUT_USER_W-1:0] rout_tuser;
  output wire [OUT-1:0] rout_tlast;
  output wire [OUT-1:0] rout_tvalid;
  input wire [OUT-1:0] rout_tready;

  // APB and interrupts
  input wire [RTR_REG_ADDR_W-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq_error;
  output wire irq_event;

  // W_SAFE forcing in force
  input wire wrp_force;

  genvar input_index;
  genvar output_index;

  // Ring read slots. The phase is TMR, because a flipped phase would give
  // both outputs the same slot.
  wire slot_phase;
  wire core_tmr_fix;

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_slot_phase (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(~slot_phase),
      .tmr_q      (slot_phase),
      .tmr_fix    (core_tmr_fix)
  );

  // Configuration
  wire [IN-1:0] cfg_in_enable;
  wire [OUT-1:0] cfg_out_enable;
  wire [IN*LEN_W-1:0] cfg_max_words;
  wire [OUT*RTR_HOLDOFF_W-1:0] cfg_holdoff;
  wire [IN*DEST_W-1:0] cfg_default_route;
  wire [OUT*IN*RTR_QUANTUM_W-1:0] cfg_quantum;
  wire [RTR_ROUTES-1:0] cfg_route_valid;
  wire [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_apid;
  wire [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_mask;
  wire [RTR_ROUTES*PERMIT_W-1:0] cfg_route_inputs;
  wire [RTR_ROUTES*DEST_W-1:0] cfg_route_dest;

  // Queue heads, by queue, then by output
  wire [IN*OUT-1:0] que_head_valid;
  wire [IN*OUT*QI_W-1:0] que_head_index;
  wire [IN*OUT*AW-1:0] que_head_start;
  wire [IN*OUT*LEN_W-1:0] que_head_length;
  wire [IN*OUT-1:0] que_head_poisoned;
  wire [IN*OUT-1:0] que_head_pending;
  wire [IN*OUT-1:0] que_flushed;
  wire [IN*OUT-1:0] que_flushed_write;
  wire [IN*PAIR_COUNT_W-1:0] que_uncorrectable;
  wire [IN-1:0] que_empty;
  wire [IN*RTR_QUEUE_DEPTH-1:0] que_entry_poisoned;
  wire [IN*FIX_W-1:0] que_tmr_fixes;

  // The same heads by output, then by queue, for the schedulers
  wire [OUT*IN-1:0] sch_head_valid;
  wire [OUT*IN*QI_W-1:0] sch_head_index;
  wire [OUT*IN*AW-1:0] sch_head_start;
  wire [OUT*IN*LEN_W-1:0] sch_head_length;
  wire [OUT*IN-1:0] sch_head_poisoned;
  wire [OUT*IN-1:0] sch_head_pending;
  wire [OUT*IN-1:0] sch_take;
  wire [OUT*FIX_W-1:0] sch_tmr_fixes;

  // Outputs, by output, then by input ring
  wire [OUT*IN-1:0] out_rd_en;
  wire [OUT*AW-1:0] out_rd_addr;
  wire [OUT*IN-1:0] out_rd_candidate;
  wire [OUT*AW-1:0] out_rd_candidate_addr;
  wire [OUT*IN-1:0] out_fix_en;
  wire [OUT*AW-1:0] out_fix_addr;
  wire [OUT*RTR_RING_W-1:0] out_fix_data;
  wire [OUT*QI_W-1:0] out_fix_index;
  wire [OUT*IN-1:0] out_poison_set;
  wire [OUT*QI_W-1:0] out_poison_index;
  wire [OUT*IN-1:0] out_done;
  wire [OUT*QI_W-1:0] out_done_index;
  wire [OUT-1:0] out_closed;
  wire [OUT-1:0] out_count_packet;
  wire [OUT-1:0] out_count_word;
  wire [OUT-1:0] out_count_poisoned;
  wire [OUT-1:0] out_count_flush;
  wire [OUT*PAIR_COUNT_W-1:0] out_count_flushed;
  wire [OUT*FIX_W-1:0] out_tmr_fixes;

  // Ingest and walk, by input
  wire [IN-1:0] ing_count_packet;
  wire [IN*LEN_W-1:0] ing_count_words;
  wire [IN*RTR_DROP_KINDS-1:0] ing_drop;
  wire [IN*FIX_W-1:0] ing_tmr_fixes;
  wire [IN*PAIR_COUNT_W-1:0] wlk_corrected;
  wire [IN*RTR_RING_W-1:0] ring_rd_data;

  // Per input: ingest, queue, walk and ring
  generate
    for (input_index = 0; input_index < IN; input_index = input_index + 1) begin : g_input
      // Ring port A requests of the ingest
      wire ing_wr_en;
      wire [AW-1:0] ing_wr_addr;
      wire [RTR_RING_W-1:0] ing_wr_data;

      // Room, reservations and packet ends between the ingest and its queue
      wire que_room;
      wire [AW-1:0] que_wr_addr;
      wire [1:0] ing_reserved;
      wire ing_push;
      wire [LEN_W-1:0] ing_push_length;
      wire [OUT-1:0] ing_push_dest;
      wire ing_rewind;

      // The queue's view for the walk
      wire [RTR_QUEUE_DEPTH-1:0] que_entry_valid;
      wire [RTR_QUEUE_DEPTH*AW-1:0] que_entry_start;
      wire [RTR_QUEUE_DEPTH*LEN_W-1:0] que_entry_length;
      wire [QI_W-1:0] que_release_index;
      wire wlk_poison_set;
      wire [QI_W-1:0] wlk_poison_index;

      // This input's bits of the output buses
      wire [OUT-1:0] que_take;
      wire [OUT-1:0] que_done;
      wire [OUT-1:0] que_poison_set;
      wire [OUT-1:0] wlk_rd_en;
      wire [OUT-1:0] wlk_rd_candidate;
      wire [OUT-1:0] wlk_fix_en;

      for (
          output_index = 0; output_index < OUT; output_index = output_index + 1
      ) begin : g_by_output
        assign que_take[output_index] = sch_take[output_index*IN+input_index];
        assign que_done[output_index] = out_done[output_index*IN+input_index];
        assign que_poison_set[output_index] = out_poison_set[output_index*IN+input_index];
        assign wlk_rd_en[output_index] = out_rd_en[output_index*IN+input_index];
        assign wlk_rd_candidate[output_index] = out_rd_candidate[output_index*IN+input_index];
        assign wlk_fix_en[output_index] = out_fix_en[output_index*IN+input_index];
      end

      // Ring ports of the walk
      wire ram_wr_en;
      wire [AW-1:0] ram_wr_addr;
      wire [RTR_RING_W-1:0] ram_wr_data;
      wire ram_rd_en;
      wire [AW-1:0] ram_rd_addr;
      wire [RTR_RING_W-1:0] ram_rd_data;

      mlg_rtr_ingest #(
          .RTR_OUTPUTS    (RTR_OUTPUTS),
          .RTR_RING_ADDR_W(RTR_RING_ADDR_W),
          .INPUT_INDEX    (input_index)
      ) u_ingest (
          .clk              (clk),
          .rst_n            (rst_n),
          .rin_tdata        (rin_tdata[input_index*RTR_WORD_W+:RTR_WORD_W]),
          .rin_tuser        (rin_tuser[input_index]),
          .rin_tlast        (rin_tlast[input_index]),
          .rin_tvalid       (rin_tvalid[input_index]),
          .rin_tready       (rin_tready[input_index]),
          .cfg_enable       (cfg_in_enable[input_index]),
          .cfg_max_words    (cfg_max_words[input_index*LEN_W+:LEN_W]),
          .cfg_default_route(cfg_default_route[input_index*DEST_W+:DEST_W]),
          .cfg_route_valid  (cfg_route_valid),
          .cfg_route_apid   (cfg_route_apid),
          .cfg_route_mask   (cfg_route_mask),
          .cfg_route_inputs (cfg_route_inputs),
          .cfg_route_dest   (cfg_route_dest),
          .que_room         (que_room),
          .que_wr_addr      (que_wr_addr),
          .ing_reserved     (ing_reserved),
          .ing_push         (ing_push),
          .ing_push_length  (ing_push_length),
          .ing_push_dest    (ing_push_dest),
          .ing_rewind       (ing_rewind),
          .ing_wr_en        (ing_wr_en),
          .ing_wr_addr      (ing_wr_addr),
          .ing_wr_data      (ing_wr_data),
          .ing_count_packet (ing_count_packet[input_index]),
          .ing_count_words  (ing_count_words[input_index*LEN_W+:LEN_W]),
          .ing_drop         (ing_drop[input_index*RTR_DROP_KINDS+:RTR_DROP_KINDS]),
          .ing_tmr_fixes    (ing_tmr_fixes[input_index*FIX_W+:FIX_W])
      );

      mlg_rtr_queue #(
          .RTR_OUTPUTS    (RTR_OUTPUTS),
          .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
      ) u_queue (
          .clk               (clk),
          .rst_n             (rst_n),
          .cfg_max_words     (cfg_max_words[input_index*LEN_W+:LEN_W]),
          .ing_reserved      (ing_reserved),
          .ing_push          (ing_push),
          .ing_push_length   (ing_push_length),
          .ing_push_dest     (ing_push_dest),
          .ing_rewind        (ing_rewind),
          .ing_wr_en         (ing_wr_en),
          .que_room          (que_room),
          .que_wr_addr       (que_wr_addr),
          .sch_take          (que_take),
          .out_done          (que_done),
          .out_done_index    (out_done_index),
          .out_closed        (out_closed),
          .out_poison_set    (que_poison_set),
          .out_poison_index  (out_poison_index),
          .wlk_poison_set    (wlk_poison_set),
          .wlk_poison_index  (wlk_poison_index),
          .que_head_valid    (que_head_valid[input_index*OUT+:OUT]),
          .que_head_index    (que_head_index[input_index*OUT*QI_W+:OUT*QI_W]),
          .que_head_start    (que_head_start[input_index*OUT*AW+:OUT*AW]),
          .que_head_length   (que_head_length[input_index*OUT*LEN_W+:OUT*LEN_W]),
          .que_head_poisoned (que_head_poisoned[input_index*OUT+:OUT]),
          .que_head_pending  (que_head_pending[input_index*OUT+:OUT]),
          .que_flushed       (que_flushed[input_index*OUT+:OUT]),
          .que_flushed_write (que_flushed_write[input_index*OUT+:OUT]),
          .que_uncorrectable (que_uncorrectable[input_index*PAIR_COUNT_W+:PAIR_COUNT_W]),
          .que_entry_valid   (que_entry_valid),
          .que_entry_start   (que_entry_start),
          .que_entry_length  (que_entry_length),
          .que_entry_poisoned(que_entry_poisoned[input_index*RTR_QUEUE_DEPTH+:RTR_QUEUE_DEPTH]),
          .que_release_index (que_release_index),
          .que_empty         (que_empty[input_index]),
          .que_tmr_fixes     (que_tmr_fixes[input_index*FIX_W+:FIX_W])
      );

      mlg_rtr_walk #(
          .RTR_OUTPUTS    (RTR_OUTPUTS),
          .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
      ) u_walk (
          .clk                  (clk),
          .rst_n                (rst_n),
          .slot_phase           (slot_phase),
          .ing_wr_en            (ing_wr_en),
          .ing_wr_addr          (ing_wr_addr),
          .ing_wr_data          (ing_wr_data),
          .out_rd_en            (wlk_rd_en),
          .out_rd_addr          (out_rd_addr),
          .out_rd_candidate     (wlk_rd_candidate),
          .out_rd_candidate_addr(out_rd_candidate_addr),
          .out_fix_en           (wlk_fix_en),
          .out_fix_addr         (out_fix_addr),
          .out_fix_data         (out_fix_data),
          .out_fix_index        (out_fix_index),
          .que_entry_valid      (que_entry_valid),
          .que_entry_start      (que_entry_start),
          .que_entry_length     (que_entry_length),
          .que_release_index    (que_release_index),
          .ram_wr_en            (ram_wr_en),
          .ram_wr_addr          (ram_wr_addr),
          .ram_wr_data          (ram_wr_data),
          .ram_rd_en            (ram_rd_en),
          .ram_rd_addr          (ram_rd_addr),
          .ram_rd_data          (ram_rd_data),
          .wlk_corrected        (wlk_corrected[input_index*PAIR_COUNT_W+:PAIR_COUNT_W]),
          .wlk_poison_set       (wlk_poison_set),
          .wlk_poison_index     (wlk_poison_index)
      );

      mlg_ram_2p #(
          .DEPTH (RING_DEPTH),
          .WIDTH (RTR_RING_W),
          .ADDR_W(AW)
      ) u_ring (
          .clk        (clk),
          .ram_wr_en  (ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data),
          .ram_rd_en  (ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(ram_rd_data)
      );

      assign ring_rd_data[input_index*RTR_RING_W+:RTR_RING_W] = ram_rd_data;
    end
  endgenerate

  // Queue heads regrouped by output
  generate
    for (output_index = 0; output_index < OUT; output_index = output_index + 1) begin : g_heads
      for (input_index = 0; input_index < IN; input_index = input_index + 1) begin : g_queue
        localparam BY_QUEUE = input_index * OUT + output_index;
        localparam BY_OUTPUT = output_index * IN + input_index;

        assign sch_head_valid[BY_OUTPUT] = que_head_valid[BY_QUEUE];
        assign sch_head_index[BY_OUTPUT*QI_W+:QI_W] = que_head_index[BY_QUEUE*QI_W+:QI_W];
        assign sch_head_start[BY_OUTPUT*AW+:AW] = que_head_start[BY_QUEUE*AW+:AW];
        assign sch_head_length[BY_OUTPUT*LEN_W+:LEN_W] = que_head_length[BY_QUEUE*LEN_W+:LEN_W];
        assign sch_head_poisoned[BY_OUTPUT] = que_head_poisoned[BY_QUEUE];
        assign sch_head_pending[BY_OUTPUT] = que_head_pending[BY_QUEUE];
      end
    end
  endgenerate

  // Per output: scheduler and output
  generate
    for (output_index = 0; output_index < OUT; output_index = output_index + 1) begin : g_output
      // Next packet from the scheduler
      wire sch_next_valid;
      wire [RTR_INPUT_INDEX_W-1:0] sch_next_input;
      wire [QI_W-1:0] sch_next_index;
      wire [AW-1:0] sch_next_start;
      wire [LEN_W-1:0] sch_next_length;
      wire sch_next_poisoned;
      wire out_next_take;

      mlg_rtr_sched #(
          .RTR_INPUTS     (RTR_INPUTS),
          .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
      ) u_sched (
          .clk              (clk),
          .rst_n            (rst_n),
          .que_head_valid   (sch_head_valid[output_index*IN+:IN]),
          .que_head_index   (sch_head_index[output_index*IN*QI_W+:IN*QI_W]),
          .que_head_start   (sch_head_start[output_index*IN*AW+:IN*AW]),
          .que_head_length  (sch_head_length[output_index*IN*LEN_W+:IN*LEN_W]),
          .que_head_poisoned(sch_head_poisoned[output_index*IN+:IN]),
          .que_head_pending (sch_head_pending[output_index*IN+:IN]),
          .cfg_quantum      (cfg_quantum[output_index*IN*RTR_QUANTUM_W+:IN*RTR_QUANTUM_W]),
          .out_closed       (out_closed[output_index]),
          .out_next_take    (out_next_take),
          .sch_take         (sch_take[output_index*IN+:IN]),
          .sch_next_valid   (sch_next_valid),
          .sch_next_input   (sch_next_input),
          .sch_next_index   (sch_next_index),
          .sch_next_start   (sch_next_start),
          .sch_next_length  (sch_next_length),
          .sch_next_poisoned(sch_next_poisoned),
          .sch_tmr_fixes    (sch_tmr_fixes[output_index*FIX_W+:FIX_W])
      );

      mlg_rtr_output #(
          .RTR_INPUTS     (RTR_INPUTS),
          .RTR_RING_ADDR_W(RTR_RING_ADDR_W),
          .OUTPUT_INDEX   (output_index)
      ) u_output (
          .clk                  (clk),
          .rst_n                (rst_n),
          .slot_phase           (slot_phase),
          .sch_next_valid       (sch_next_valid),
          .sch_next_input       (sch_next_input),
          .sch_next_index       (sch_next_index),
          .sch_next_start       (sch_next_start),
          .sch_next_length      (sch_next_length),
          .sch_next_poisoned    (sch_next_poisoned),
          .out_next_take        (out_next_take),
          .que_entry_poisoned   (que_entry_poisoned),
          .out_rd_en            (out_rd_en[output_index*IN+:IN]),
          .out_rd_addr          (out_rd_addr[output_index*AW+:AW]),
          .out_rd_candidate     (out_rd_candidate[output_index*IN+:IN]),
          .out_rd_candidate_addr(out_rd_candidate_addr[output_index*AW+:AW]),
          .ring_rd_data         (ring_rd_data),
          .out_fix_en           (out_fix_en[output_index*IN+:IN]),
          .out_fix_addr         (out_fix_addr[output_index*AW+:AW]),
          .out_fix_data         (out_fix_data[output_index*RTR_RING_W+:RTR_RING_W]),
          .out_fix_index        (out_fix_index[output_index*QI_W+:QI_W]),
          .out_poison_set       (out_poison_set[output_index*IN+:IN]),
          .out_poison_index     (out_poison_index[output_index*QI_W+:QI_W]),
          .out_done             (out_done[output_index*IN+:IN]),
          .out_done_index       (out_done_index[output_index*QI_W+:QI_W]),
          .out_closed           (out_closed[output_index]),
          .wrp_force            (wrp_force),
          .cfg_out_enable       (cfg_out_enable[output_index]),
          .cfg_holdoff          (cfg_holdoff[output_index*RTR_HOLDOFF_W+:RTR_HOLDOFF_W]),
          .rout_tdata           (rout_tdata[output_index*RTR_WORD_W+:RTR_WORD_W]),
          .rout_tuser           (rout_tuser[output_index*RTR_OUT_USER_W+:RTR_OUT_USER_W]),
          .rout_tlast           (rout_tlast[output_index]),
          .rout_tvalid          (rout_tvalid[output_index]),
          .rout_tready          (rout_tready[output_index]),
          .out_count_packet     (out_count_packet[output_index]),
          .out_count_word       (out_count_word[output_index]),
          .out_count_poisoned   (out_count_poisoned[output_index]),
          .out_count_flush      (out_count_flush[output_index]),
          .out_count_flushed    (out_count_flushed[output_index*PAIR_COUNT_W+:PAIR_COUNT_W]),
          .out_tmr_fixes        (out_tmr_fixes[output_index*FIX_W+:FIX_W])
      );
    end
  endgenerate

  // Registers, counters and interrupts
  mlg_rtr_host #(
      .RTR_INPUTS     (RTR_INPUTS),
      .RTR_OUTPUTS    (RTR_OUTPUTS),
      .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
  ) u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .que_empty         (que_empty),
      .out_closed        (out_closed),
      .ing_count_packet  (ing_count_packet),
      .ing_count_words   (ing_count_words),
      .ing_drop          (ing_drop),
      .que_flushed       (que_flushed),
      .que_flushed_write (que_flushed_write),
      .que_uncorrectable (que_uncorrectable),
      .wlk_corrected     (wlk_corrected),
      .out_count_packet  (out_count_packet),
      .out_count_word    (out_count_word),
      .out_count_poisoned(out_count_poisoned),
      .out_count_flush   (out_count_flush),
      .out_count_flushed (out_count_flushed),
      .ing_tmr_fixes     (ing_tmr_fixes),
      .que_tmr_fixes     (que_tmr_fixes),
      .sch_tmr_fixes     (sch_tmr_fixes),
      .out_tmr_fixes     (out_tmr_fixes),
      .core_tmr_fix      (core_tmr_fix),
      .cfg_in_enable     (cfg_in_enable),
      .cfg_out_enable    (cfg_out_enable),
      .cfg_max_words     (cfg_max_words),
      .cfg_holdoff       (cfg_holdoff),
      .cfg_default_route (cfg_default_route),
      .cfg_quantum       (cfg_quantum),
      .cfg_route_valid   (cfg_route_valid),
      .cfg_route_apid    (cfg_route_apid),
      .cfg_route_mask    (cfg_route_mask),
      .cfg_route_inputs  (cfg_route_inputs),
      .cfg_route_dest    (cfg_route_dest),
      .irq_error         (irq_error),
      .irq_event         (irq_event)
  );

endmodule
