Verification plan
=================

The block is verified against one C++ transaction-level model written from the interface specification by people who did not read the RTL. A C++ harness drives the Verilated ``mlg_top`` through every port, the wrapper's serial port included, and flips bits in the behavioural SRAM models and the TMR copies. A model of the wrapper runs beside the reference model. The harness compares packets, decisions, counters and read-back memory contents with the model exactly. Where the specification says that an order is free, a test either avoids the race or accepts both outcomes. The two hardest units, the memory with its arbiters and the encoder, have testbenches of their own, and every unit has a directed unit test. Handshakes, FIFOs and the interlock carry concurrent assertions in bound checkers under ``dv/assert/``, compiled into every test.

Where tests live
----------------

.. list-table::
   :header-rows: 1

   * - Folder
     - Content
   * - ``dv/tests/unit/``
     - SystemVerilog unit testbenches, each with its file list
   * - ``dv/assert/``
     - Bound checkers with concurrent assertions
   * - ``dv/model/``
     - C++ reference model and the Murphi models
   * - ``dv/harness/``
     - C++ harness around the Verilated ``mlg_top`` and the top-level tests
   * - ``dv/tests/cases/``
     - Test inputs the project writes itself
   * - ``dv/tests/known_failures.txt``
     - Tests that fail today, each with its reason

``make test`` runs the unit and top-level tests on fixed seeds and prints one line per test and a closing count. The top-level tests run on a build of the harness with Verilator's coverage counters, once for both ``make test`` and ``make coverage``, so that the longest of them, such as the full scrub pass, run only once in CI. The counters change no result. ``make model`` runs the Murphi models.

Cover points
------------

Each point names the test that must reach it.

.. list-table::
   :header-rows: 1

   * - Area
     - Point
     - Test
   * - Ingest
     - Each of the six malformed kinds, recovery at the next SOF, abort before and after the first tile row
     - ``tb_ingest``, ``malformed``, ``dead_pixels``
   * - Ingest
     - Frame dropped at the limit of frames in flight, count restarted by disable
     - ``tb_ingest``
   * - Ingest
     - Dead pixel in column 0, whole dead column, adjacent dead pixels, saturated dead pixel
     - ``tb_ingest``
   * - Ingest
     - A SOF pixel in the watchdog's firing cycle starting a new frame with no SOF_IN_FRAME, an EOL pixel there discarded with no SHORT_LINE, and WATCHDOG of 1 and 2 with the next frame 2 and 50 cycles after the cut frame's last pixel, each cut frame aborted and counted once and the next frame sent whole
     - ``watchdog_fire_pixel``, ``watchdog_short_limit``
   * - Encoder
     - Full rate with random bubbles, widths of 1 to 64 tiles, heights 16 to 1,024, aborts and disables in mid row, pacing, the overrun at the tolerated stall and one cycle past it, random conv1 kernels and thresholds and uploaded conv2 rows, against the model's tile features
     - ``tb_encoder``
   * - Encoder
     - Block sums, conv1, OR pool, running sums and parity of every field against the specification's formulas, rows cut by aborts and disables, memories starting with undefined or scrambled content
     - ``tb_enc_front``
   * - Encoder
     - The three writers of the weight memory and their order, the fill after reset and on command, READ data, a single error counted once over rereads, double errors marked until rewritten, the walk within its bound
     - ``tb_enc_weights``
   * - Encoder
     - Reset weights, fills from several seeds, uploaded rows, hand-made conv1 kernels, a tile plus a constant giving the same signature, every weight command and refusal, a weight register write in the first cycle after reset, a write of a row whose write-back is queued
     - ``encoder_weights``, ``weight_commands``
   * - Encoder
     - Single and double errors in the weight memory, parity errors and stale or misplaced fields in the line memory, both fields of the pending store and the pooled maps, one copy of every new TMR register flipped under traffic
     - ``weight_upsets``, ``encoder_parity``, ``encoder_tmr_upset``
   * - Hasher
     - Bands 1 to 8, k 1 to 4, every partition size
     - ``tb_hasher``, ``bands_k``
   * - Memory
     - Each ordering rule, interlock full (three entries), every meeting point of the specification
     - ``tb_memory``
   * - Memory
     - Worst wait of each requester against the stated bound, host grants only in host slots
     - ``tb_memory``
   * - Memory
     - Single and double errors found by lookup, insert, scrubber and host, upset between a RMW's read and write
     - ``tb_memory``, ``ecc_flips``, ``upsets``, ``upset_rate``, ``scrub_repair``
   * - Memory
     - One and two bits flipped before an insert's read, between its read and write-back, and after it
     - ``rmw_upset``
   * - Learn
     - Learn and watch, threshold edges, invalid and saturated tiles not inserted, shadow inserts
     - ``tb_learn``, ``learn_watch``, ``aging``
   * - Learn
     - Requests joining a deferred swap, deferred swap kept across disable, hold-off ended by disable, aborted frames not counted for the hold-off, upset of each copy of the aging register
     - ``tb_learn``, ``swap_points``, ``aging_abort``, ``learn_tmr_upset``
   * - Learn
     - SWAP written at every point of a tile row and around the sampling edge of the frame start
     - ``swap_points``
   * - Scorer
     - Ties in the top-16 list, fewer than 16 tiles, trigger rise and hysteresis, abort marker
     - ``tb_scorer``
   * - Telemetry
     - Token drop, backpressure drop, downlink held off for several frames, sequence count wrap
     - ``tb_telemetry``, ``backpressure``, ``token_exact``, ``telemetry_holdoff``, ``sequence_wrap``
   * - Scrubber
     - Initial clear rate, walk order and interval, degraded marking, clear not stopped by disable
     - ``tb_scrubber``
   * - Host
     - Every register's reset value and access type, every refused write, TMR upset in each copy, watchdog, with four channels and with one
     - ``tb_host``, ``tb_host_one``
   * - Host
     - Slot table rules (each rule broken alone, close pairs across the halves and round the wrap, 2,000 random tables against the testbench's own rule check), read-back, a refused write keeping the current table, traffic and host upload under non-reset tables changed in mid-traffic
     - ``tb_host``, ``slot_table``
   * - Host
     - A slot table change landing at every phase of the wheel, the wheel at which it takes effect, and host writes waiting across the change within the bound taken over both tables
     - ``slot_table_change``
   * - Host
     - Leanest legal slot table for one channel with every other owner busy, no frame dropped at the limit and no tile waiting for a clear
     - ``frames_in_flight``
   * - Host
     - CTRL.CLEAR refused on partitions that are misaligned, run past the memory or overlap an enabled or clearing channel, and accepted beside them, while a channel learns, with its packets and every SRAM word equal to the model
     - ``tb_host``, ``clear_refused``
   * - Host
     - A busy flag that rises or falls in the cycle before a write's setup phase, in the setup phase or in the access phase, for every busy source, with the outcome decided by the flags of the setup phase. At the top level, WEIGHT_BUSY falling after a WRITE command at every delay, each write refused exactly when STATUS read busy at the same delay
     - ``tb_host``, ``tb_host_one``, ``lock_timing``
   * - AXI
     - Every SLVERR case, bursts of 1 to 16 beats with random stalls, access held off before the initial clear
     - ``tb_host``, ``axi_window``, ``axi_stress``
   * - AXI
     - An upload of zeros over the active half after a tile was learned, the tile then scoring 8 and inserted again, and under traffic a host write of a tile's band 0 word from 0 to 400 cycles after the tile's last pixel, with either order of write and insert accepted from the word read back and the tile scored again
     - ``upload_learned``, ``upload_after_insert``
   * - Reset
     - Core reset in mid-traffic, an access on every port in the first cycle after reset, random initial state and random SRAM content
     - ``reset_midtraffic``, ``apb_first_cycle``, ``init_random``, ``init_garbage``
   * - Reset
     - Core reset with the first, second, middle, last but one and last word of a packet on the downlink, the cut packet dropped at the next start flag and the next packet whole
     - ``reset_mid_packet``
   * - Aging
     - Four channels swapping in the same frame on short frames, no tile waiting for a clear, decisions equal to the model
     - ``aging_full_rate``
   * - Hand-over
     - A channel disabled in the middle of a clear, its range given to another channel, and a re-enable refused until the clear has landed
     - ``handover``
   * - Test wrapper
     - W_SAFE entered and left in the middle of a handshake on every AXI channel, the pixel streams, the downlink and APB, and an APB access started while W_SAFE holds the bus, which must complete after W_SAFE ends
     - ``tb_wrapper``, ``wrapper_safe``, ``wrapper_safe_apb``
   * - Test wrapper
     - WIR read back, WBY and WBR length and cell order, WS_PRELOAD, WS_EXTEST, W_CLAMP, WS_INTEST_RING with one ``clk`` pulse per update
     - ``tb_wrapper``, ``wrapper_registers``, ``wrapper_extest``, ``wrapper_clamp``, ``wrapper_intest``
   * - Test wrapper
     - Wrapper reset and core reset alone in mid-traffic, short ``wrstn`` pulses, random start state of both domains
     - ``wrapper_resets``, ``wrapper_reset_pulse``, ``wrapper_random_start``
   * - Test wrapper
     - WS_INTEST_RING with ``clk`` stopped right after W_SAFE and around a core reset, and releases of ``rst_n`` that the two synchronizers resolve one edge apart with an APB access waiting
     - ``tb_wrapper``
   * - Test wrapper
     - An APB write held through a core reset, in and out of W_SAFE, at four phases of ``clk`` against ``wrck``
     - ``apb_reset_hold``
   * - TMR
     - Upset in one copy of learning control's aging register, outvoted and counted
     - ``learn_tmr_upset``
   * - TMR in the netlist
     - Three flip-flops per TMR bit in the synthesized ``mlg_top`` and ``mlg_cmp_top``, and an upset injected into one copy of each netlist corrected and counted
     - ``make netlist-tmr`` and ``make netlist-sim``, outside CI
   * - Netlist from X
     - Control outputs known through reset, register reads, packets and AXI data equal to the model on the synthesized ``mlg_top``, and register reads, interrupts, packets and raw-pixel CRCs of tiles of several kinds of content equal to the compressor's model on the synthesized ``mlg_cmp_top``
     - ``make netlist-sim``, outside CI
   * - Router input
     - Every drop kind at several word positions, a start flag inside a packet, an input disabled inside a packet, and a drop at a word with ``tlast`` leaving the input idle rather than discarding
     - ``tb_rtr_input``, ``malformed``, ``tlast_drops``
   * - Router routing
     - First match, masks, invalid entries, the default route, unpermitted and unrouted packets, a table write from three edges before to three edges after word 0
     - ``routing``, ``route_timing``
   * - Router admission
     - A full queue with the next first word held off, full rings at several MAX_WORDS values, every refusal of MAX_WORDS and QUANTUM
     - ``full_queue``, ``full_ring``, ``refusals``
   * - Router outputs
     - Back-to-back packets of odd and even lengths, deficit round robin turns that keep and drop their deficit, a head pending behind another output's entries
     - ``tb_rtr_output``, ``back_to_back``, ``fairness``
   * - Router flush
     - Stalls of HOLDOFF - 1 and HOLDOFF edges, a flush with the port's word inside a packet and with a packet's last word held and one to four packets behind it, an output that dies with a last word on its port, an output closed at every offset around a last word
     - ``holdoff_exact``, ``flush_held_last``, ``flush_dead_last``, ``disable_offsets``, ``flush_release``
   * - Router upsets
     - A single error found by the walk and by each output, both write-back slots taken, a double error poisoning its packet once, one copy of every TMR register
     - ``ring_upsets``, ``multicast_upset``, ``writeback_queue``, ``poison_holdoff``, ``tmr_upsets``

Line and branch coverage
------------------------

``make coverage`` builds every unit testbench and every build of the harnesses (default, small, cmp, rtr and rtr_small) with Verilator's line coverage, runs each test once on its fixed seed and merges the counts. Verilator places a point on each statement block and on each side of every ``if``, ``case`` item and conditional operator inside a procedural block. ``dv/coverage/report.py`` counts a point of ``rtl/*.v`` as reached when any instance in any build reached it, and requires 90% of the line points and 90% of the branch points. A build or test that fails, or a run that wrote no counts, fails the check. Points that no test can reach are listed with their reason in ``dv/coverage_waivers``. Today these are only the constant functions that build the SECDED check matrix and the reset partition size, which run at elaboration. The report prints each file's figures, and ``build/coverage/missed.txt`` lists every missed point with its source line.

In a clean ``bash .ci/run`` of this state on eight cores, ``make coverage`` reached 826 of 828 line points (99.7%) and 1,159 of 1,165 branch points (99.4%) of the RTL, with 18 points waived. The missed points are two lines and two branches in ``mlg_learn`` and one branch each in ``mlg_cmp_packer``, ``mlg_enc_weights``, ``mlg_cmp_send`` and ``mlg_cmp_form``. The counts of ``flood_share_rtr_small``, a listed known failure, are merged like those of any other run.

``make coverage-rtr`` runs the router's harness tests on both builds and its five unit testbenches on their own and checks only ``rtl/mlg_rtr_*.v``, which took 4 minutes 20 seconds and 704 CPU seconds with three jobs on an earlier state, the rebuild of both router harnesses included. The shared units (``mlg_tmr_reg``, the SECDED encoder and decoder, ``mlg_ram_2p`` and the wrapper's parts) are judged in the full run, where the other blocks reach them as well. The router's files reached the figures below in that CI run:

.. list-table::
   :header-rows: 1

   * - File
     - Line points
     - Branch points
   * - ``mlg_rtr_ingest``
     - 32 of 32
     - 38 of 38
   * - ``mlg_rtr_queue``
     - 13 of 13
     - 10 of 10
   * - ``mlg_rtr_sched``
     - 12 of 12
     - 22 of 22
   * - ``mlg_rtr_output``
     - 17 of 17
     - 58 of 58
   * - ``mlg_rtr_walk``
     - 34 of 34
     - 48 of 48
   * - ``mlg_rtr_host``
     - 34 of 34
     - 36 of 36
   * - ``mlg_rtr_host_regs``
     - 13 of 13
     - 18 of 18
   * - Router total
     - 155 of 155 (100%)
     - 234 of 234 (100%)

``mlg_rtr_core``, ``mlg_rtr_top`` and ``mlg_rtr_wrapper`` hold only instances and continuous assignments, so they have no points. ``tlast_drops`` reaches two points that the other harness tests miss: the idle state after an idle packet of one word and the idle state after a length drop at a word with ``tlast``.

The bound checker of ``ordering_cases_rtr`` once allowed a full queue one cycle less than the 16 cycles in which it is released, and failed that test until its window was corrected.

Stated targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured by
   * - Zero input stalls with four channels at one pixel per cycle, learning on, default scrub rate and continuous host upload, four 256x256 frames per channel
     - ``throughput_default`` in ``make test``
   * - Tile-to-score latency of at most 64 cycles on channels 1 to 3 while channel 0 floods
     - ``isolation_default`` and ``isolation_rate_default``
   * - Delivered telemetry of channels 1 to 3 within 5% of their token rate while channel 0 floods, and their packets unchanged by channel 0's faults and reconfiguration
     - ``isolation_rate_default`` and ``isolation_differential_default``
   * - Full scrub pass of 2 Mbit in at most 25 ms at the default rate
     - ``scrub_pass_time_default``
   * - Every single-bit error corrected and every double-bit error flagged with upsets every 10,000 cycles
     - ``upset_rate_default`` in ``make test``, at the reset scrub interval with 105 upsets (one in five double) through the whole first pass, in any word. Channels 1 and 3 learn two-tile frames, and about half the upsets are aimed at words that they have learned or are about to learn, while all four partitions stay enabled. Each upset keeps clear of tiles in flight, so the model predicts every lookup and insert that meets it, including the invalid tiles and packets that a double causes. The scrubber's progress is known only as an upper bound, so the counters of each source are checked against bounds from the model's tiles, and the singles corrected by inserts and by the scrubber must add up to the singles injected. After the second pass the SRAM must hold no single error and every double, with the degraded state, events and host reads equal to the model. The run corrected all 84 singles (12 by inserts, 72 by the scrubber) and flagged all 21 doubles in 2,118,786 cycles. ``upsets_default`` and ``upsets_small`` place 12 and 5 upsets in unused halves ahead of the walk at four times the reset rate.

Formal properties
-----------------

``make formal`` runs every SymbiYosys job in ``dv/formal/`` at the small bank depth, except the held-out jobs that the Makefile names, each of which is in the known issues. Every job has a cover task or a reach run that shows its checks are reached, and a job passes only when all its tasks pass, so an undecided task fails it.

.. list-table::
   :header-rows: 1

   * - Job
     - Property
     - Engine
   * - ``mlg_learn_contain``
     - No lookup or insert of learning control leaves the partition in force, including a partition moved while the channel was disabled
     - PDR, unbounded
   * - ``mlg_clear_contain``
     - No clear write leaves the partition in force, with partition changes under the host's lock
     - k-induction, k = 4
   * - ``mlg_top_contain``
     - No lookup, insert or clear write of any channel, at its grant or at the SRAM, leaves the channel's partition registers, on ``mlg_top`` with every pin free, the wrapper in any instruction and partitions moved through APB or the boundary register, two channels. The units that the property does not depend on are cut free, and APB at the core keeps to its protocol.
     - k-induction, k = 3
   * - ``mlg_memory_order``
     - Every read of bank 0 returns the word as the accesses granted before it left it, with four channels and their clear engines, scrubber RMWs, host reads and writes and a slot table that changes every cycle
     - k-induction, k = 4
   * - ``mlg_learn_presence``
     - No live inserted signature reads as absent unless flagged invalid, in any band, with host writes to any word of the bank and a second channel's lookups, inserts and clears outside the partition at the same bank, against a memory that obeys the rules ``mlg_memory_order`` proves
     - k-induction, k = 8
   * - ``mlg_presence_memory``
     - No live inserted signature reads as absent, through ``mlg_memory`` with its arbiters and banks, for one channel in one band, with a second channel, the scrubber and the host at the same bank and a slot table that changes every cycle. The watched word starts cleared and there are no upsets.
     - k-induction, k = 8
   * - ``mlg_arbiter_service``
     - Every channel requester is granted within 13 cycles, and 25 after a refusal at its own slot, with the reset slot table
     - k-induction, k = 16
   * - ``mlg_memory_service_channels``
     - Every channel requester of bank 0 is granted within 2G + 1 cycles, and 4G + 1 after a refusal at its own slot, with any slot table whose owners' slots are at least three apart. The cover task reaches both with a table that gives channel 0 four slots.
     - k-induction, k = 20
   * - ``mlg_memory_service_scrubber``
     - Scrub RMWs and clears of bank 0 are granted within 2G + 1 cycles, and 4G + 1 after a refusal at an own slot whose decision saw them, a clear counted to the read cycle of its slot, for any such table, while no channel request is for the word
     - k-induction, k = 6
   * - ``mlg_memory_service_host``
     - Host reads and writes of bank 0 are granted within the same bounds, also while the scrubber reads the word at most once
     - k-induction, k = 6

   * - ``mlg_enc_maps_order``
     - No pooled map is overwritten before conv2 has read it, and every tile of a finished half is read exactly once or the frame is aborted as an overrun, on ``mlg_encoder`` with the real pooled maps, conv2 and weight memory, frames of one to three tiles, and the front end's datapath replaced by free writes that keep its contract
     - PDR, unbounded
   * - ``mlg_enc_weight_writers``
     - A host row write is never undone by the fill or a write-back, on ``mlg_enc_weights`` with one watched row that can take up to two upsets, the decoder replaced by its specified outcome
     - k-induction, k = 4
   * - ``mlg_cmp_packer_bits``
     - The compressor's packer loses, moves and duplicates no code bit: a watched bit position of a tile of at most 99 words leaves in its word at its place, or as a zero past the code, and every good end reports the tile's word count and code length
     - k-induction, k = 2
   * - ``mlg_cmp_first_word``
     - A good end that finds the packet unit's queue empty and nothing being sent has its packet's first word presented no later than 6 cycles after its edge while ``pkt_tready`` is high. The ring array is cut.
     - PDR, unbounded
   * - ``mlg_cmp_ring_order``
     - A watched code word is not overwritten before the packetizer reads it and leaves unchanged at its place in its own packet, after the packets queued ahead of it, over any number of laps of rings of 4 and 8 words, with a tile limit of 2 words under the admission contract. The ring array is cut and the copies of each TMR register are merged. The cover task sends a word of the third lap at the ring of 4 words.
     - k-induction, k = 2
   * - ``mlg_rtr_ring_order``
     - A watched ring word is not overwritten while its packet is open, queued or being sent, its queue entry stays valid until the packet has left, no packet starts that was not queued, and each packet leaves after those queued ahead of it, whole and in order with the watched pair at its place. One input and one output run at a ring of 4 ring words with MAX_WORDS of 2 to 4, and the queue leaves reset empty at any place of its ring pointers. The ring array is cut, and the SECDED units and the walk are stand-ins that see no error.
     - BMC, 18 cycles
   * - ``mlg_rtr_queue_bound``
     - Valid and reserved entries never exceed the 16 places, with the real ingest. An entry leaves within 16 cycles once it and every older entry are done for both outputs, and while an output stays closed every entry it has not taken is marked done for it within 16 cycles, with the ingest cut to free packet ends that keep the places bound.
     - k-induction, k = 4 and k = 6
   * - ``mlg_rtr_service``
     - The oldest waiting packet of either of two inputs is presented within the specified service bound of its turn end or arrival, with MAX_WORDS of 2 to 3, quanta of MAX_WORDS to 4 and the output open and ready
     - BMC, 36 cycles
   * - ``mlg_rtr_output_hold``
     - ``rout_tvalid`` never falls and ``rout_tdata``, ``rout_tuser`` and ``rout_tlast`` never change while ``rout_tvalid`` is high and ``rout_tready`` low, through a flush and a disable, with the real TMR output register and free scheduler, ring and configuration
     - k-induction, k = 4

No false absence with the real memory is proved in one job for one band (``mlg_presence_memory``), and for every band in two parts: the memory keeps grant order with every requester in play, and learning control never loses a live signature against a memory that keeps it. Every legal slot table meets the spacing that the service jobs assume, because the legal rules are stricter. The simulation forms of the properties are in ``dv/assert/`` and run in the memory, learning control and scrubber unit tests and in every top-level test. The compressor's proofs have theirs in the packer and packet unit checkers, which run in ``tb_cmp_coder`` and ``tb_cmp_packet``. There the packer's words are compared with every bit of the tile's code, and the packet unit's code words with every word of its good tiles, so a changed word must end in a poisoned packet.

A host write to a word replaces the bits it held, so they are no longer live (Malegaon-AD interface specification, Aging). Both presence proofs and the presence checker place the host write in the bank's grant order, which ``mlg_memory_order`` proves is the order the memory keeps. Bits of an insert RMW granted before the host write need not be found afterwards, those of one granted after it must be, and a lookup granted before it must still find the bits. The host may write the watched word in both proofs. The checker is bound in the core, where the memory's host port is visible, and ``tb_learn``, whose memory has no host, binds it to learning control alone. It keeps the last insert into each half of every bank and ends that record when a host write to its word is granted.

The router's jobs have their simulation forms in ``mlg_rtr_props_chk.sv`` (ring ownership and write-backs, the order of packets and words at every output, the release and sweep bounds and the service bound), in ``mlg_rtr_queue_chk.sv`` (places) and in ``mlg_rtr_output_chk.sv`` (the hold of the presented word). They run in every router harness test on both builds, and the queue, ring and output checkers also in ``tb_rtr_input``, ``tb_rtr_input_small`` and ``tb_rtr_output``. The order checker keeps what each ingest wrote to its ring, so a word that leaves changed must end in a poisoned packet, and an entry may leave unsent by one of its outputs only after that output was closed.

Lossless tile compressor
------------------------

The compressor has a reference model of its own in ``dv/cmp/model/``, written from its part of the interface specification, and a decoder in ``dv/cmp/decoder/``, written separately from the same specification without reading the model or the RTL. The harness in ``dv/cmp/harness/`` drives the Verilated ``mlg_cmp_top`` through every port, the wrapper's serial port included, and flips bits in the ring's SRAM model, the block store and the TMR copies. Every packet is compared with the model word for word, decoded back to its tile by the decoder, which also checks that every block took the option the coding rules choose, and checked against its raw-pixel CRC. The coder with the packer has a testbench of its own (``tb_cmp_coder``) with an encoder written from the specification in the testbench, and ingest with the predictor, the packet unit, the host, the wrapper and the two-port RAM each have a unit test. The harness tests run as ``NAME_cmp`` in ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``content_cmp``
     - Content classes that reach every option and tie (flat tiles, zero runs of every length, gradients, noise that makes each k from 1 to 10 win, spikes, second extension, incompressible noise, all 4,095, edges at every tile border, random tiles), every packet equal to the model and decoded, with counts of each option, tie and run end, and the compression ratio per class
   * - ``throughput_cmp``, ``latency_cmp``
     - No input stall with ``pkt_tready`` high over 1,200 tiles of mixed content at one beat per cycle, and the largest latency from a tile's last beat to its first packet word
   * - ``back_to_back_cmp``, ``backpressure_cmp``, ``holdoff_full_cmp``
     - Tiles with and without bubbles, random output backpressure, and a hold-off of many tiles with the ring and queue full
   * - ``malformed_cmp``
     - Every malformed kind at several beat positions, a descriptor inside a tile, each reserved bit, counts by kind
   * - ``disable_cut_cmp``
     - ENABLE cleared at every cycle from a tile's last beat to its first packet word, and set again in mid-tile (review case C8)
   * - ``apid_change_cmp``, ``sequence_wrap_cmp``, ``counter_delay_cmp``
     - An APID change between packets, the sequence count wrap on one channel, counters and causes within four cycles of their events
   * - ``reset_values_cmp``, ``apb_first_cycle_cmp``, ``reset_midtraffic_cmp``, ``reset_packet_positions_cmp``
     - Reset values, an access in the first cycle after reset, reset under traffic, and reset with the first, second, middle, last but one and last word of a packet on the port, the next packet whole (review case C1)
   * - ``wrapper_instructions_cmp``, ``wsafe_traffic_cmp``
     - Every wrapper instruction, and W_SAFE entered and left under traffic and held past the hold-off limit with no event (review case C5)
   * - ``ring_upsets_cmp``, ``scrub_holdoff_cmp``
     - Single and double errors in ring words (corrected and counted once, or the packet poisoned and counted), and a hold-off of several frames with upsets every 10,000 cycles, every packet unpoisoned and every correction counted once (review case C6)
   * - ``store_parity_cmp``, ``tmr_upsets_cmp``
     - Parity errors in the block store (coded with no compression, poisoned, counted), and one copy of every TMR register of the coder, the queue, the packetizer and the host flipped under traffic, with no other packet changed (review cases C2, C3, C7)

Downlink packet router
----------------------

The router has its own transaction-level model in ``dv/rtr/model/``, written from its part of the interface specification without reading the RTL, and a harness in ``dv/rtr/harness/`` around the Verilated ``mlg_rtr_top`` in its wrapper. The harness drives every input with packets and every output with backpressure, and hands the model the words that each input actually accepted. The model applies the input checks, the route table and admission, and keeps each input's queued packets. Every packet that leaves an output is compared with the model bit for bit, start, last and poison flags included, in order per input and output. The order between inputs is left to the deficit round robin, so the harness checks each packet's wait against the specification's service bound instead, plus the 10 cycles of the first-word latency. The wait is counted from the later of the packet's last input word and the end of its input's previous packet at that output. Because the output chooses a packet while the one before it is sent, a turn can end up to one packet earlier than that, so the check is looser than the bound by up to a packet. At the end of every test each register and counter is read and compared with the model.

Timing enters the model only where the specification gives a rule in cycles: routes are taken from the table as it stands after the edge of word 0, enable edges, the hold-off count and reset. Around a close or an opening of an output the model allows a packet to be sent or released, and it then checks that every packet is sent or counted in FLUSHED exactly once. Upsets are put into the ring SRAM models and the TMR copies through VPI. A ring word is found by its content (data and check bits), so the tests do not depend on how the rings are allocated.

Each test runs on the default build as ``NAME_rtr`` and on the small build as ``NAME_rtr_small``, except the six that need two outputs (``multicast_rates``, ``multicast_upset``, ``writeback_queue``, ``holdoff_flush``, ``flush_beside`` and ``flush_dead_last``). ``make rtr-model-selftest`` runs the model's self-test, which is also the top-level test ``rtr_model_selftest``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``reset_values``, ``apb_first_cycle``, ``refusals``, ``counters_irq``
     - Reset values and access types of every register, an access in the first cycle after reset, every refusal of MAX_WORDS and QUANTUM (the sequence of review case P6 and a value above 256, review case P5), counters within four cycles of their events, causes and interrupt lines
   * - ``traffic``, ``malformed``
     - Random legal packets with bubbles, random backpressure and multicast under a random route table, and every malformed kind at several word positions, a start flag inside a packet, idle packets and inputs disabled inside a packet
   * - ``routing``, ``route_timing``, ``enable_edges``
     - First match, masks, invalid entries, the default route, the unpermitted packet of review case P3, unrouted packets, table, default route and quantum changes under traffic, a route write and an input enable from three edges before to three edges after word 0, and an input disable around a packet's last word
   * - ``multicast_rates``, ``back_to_back``, ``latency``
     - Multicast with the outputs at 95% and 35% ready, back-to-back packets of odd and even lengths each taking at most L + (L mod 2) cycles (review case P4), and the first word within 10 cycles at an idle output
   * - ``full_queue``, ``full_ring``
     - The queue of review case P2 (the next first word sees ``rin_tready`` low) and full rings at several MAX_WORDS values on every input at once
   * - ``holdoff_flush``, ``holdoff_single``, ``flush_release``, ``holdoff_exact``
     - An output stuck for 20,000 cycles under traffic with no input stall and the other output's rate within 5% (review case P1), a hold-off limit raised in a stall, full queues given back within the flush bound, and stalls of HOLDOFF - 1, HOLDOFF and more edges
   * - ``disable_offsets``, ``reenable``, ``ordering_cases``
     - An output disabled at every offset from -4 to +4 cycles around a packet's last word (review case P1), outputs and inputs disabled and enabled under traffic, and the counterexamples of the router ordering models
   * - ``ring_upsets``, ``multicast_upset``, ``writeback_queue``, ``poison_holdoff``, ``upset_rate``
     - Single errors corrected, written back and counted once, double errors sent poisoned, a single error in a multicast word with the second output 0 to 4 cycles behind (review case P7), up to four single errors in neighbouring words of one packet, a double error counted once through a hold of 10,000 cycles (review case P8), and upsets every 10,000 cycles under traffic
   * - ``tmr_upsets``, ``tmr_held_output``
     - One copy of every TMR register of the core flipped under traffic, some two at a time, and every copy in turn while an output holds a word through a stall (review case P9), each counted once in TMR_FIXES with nothing else changed
   * - ``reset_midtraffic``, ``reset_packet_positions``, ``wsafe_traffic``, ``wrapper_instructions``, ``wrapper_resets``
     - Resets under traffic and at five word positions of an output packet with the next packet whole, W_SAFE under traffic held past the hold-off limit with no flush, every wrapper instruction through the serial port, and ``wrstn`` and ``rst_n`` each alone under traffic, in WS_BYPASS and in W_SAFE
   * - ``tlast_drops``, ``flush_held_last``
     - One-word packets with an idle APID or a bad version and two-word packets with a bad length, each dropped at a word with ``tlast`` and followed by a stray word that must count as NO_START, and a flush that finds a packet's last word held at the port with one to four packets read or chosen behind it
   * - ``flush_dead_last``
     - Output 1 takes words 0 to 6 of an 8-word multicast packet and then stays not ready, so it flushes at a HOLDOFF1 of 20 with the last word on its port, and input 1 sends 40 six-word packets. Input 1 may stall no more than in the same run with output 1 ready, every packet leaves output 0 whole, STATUS.EMPTY1 sets, the held word stays on the port, and once taken it counts in PACKETS_OUT1
   * - ``throughput``, ``fairness``, ``flood_share``, ``flush_beside``
     - The measured targets below, which each test prints with its target

.. list-table::
   :header-rows: 1

   * - Target
     - Measured by
   * - No input stall over 1,000 packets per input, with 26-word packets on input 0, packets of up to 104 words at one per 129 cycles multicast on input 1 and inputs 2 and 3 at 10% each, both outputs ready
     - ``throughput_rtr`` and ``throughput_rtr_small``
   * - A backlogged output sends a packet of L words in at most L + (L mod 2) cycles
     - ``back_to_back_rtr`` and ``back_to_back_rtr_small``
   * - First word within 10 cycles of the last input word at an idle output
     - ``latency_rtr`` and ``latency_rtr_small``
   * - While input 0 floods both outputs with 256-word packets, no stall and no wait past the service bound on the other inputs, which offer a 64-word packet every 320 cycles, below their quantum share
     - ``fairness_rtr`` and ``fairness_rtr_small``
   * - The same with the other inputs at exactly their quantum share, in 64-word packets and then in even lengths of 4 to 256 words (128 in the small build)
     - ``flood_share_rtr`` and ``flood_share_rtr_small``
   * - Each backlogged input gets its quantum share of each output within 5%, with quanta of 256 to 1,024 words and packets that leave part of each quantum over
     - ``fairness_rtr`` and ``fairness_rtr_small``
   * - Every single error corrected and every double error poisoned with upsets every 10,000 cycles
     - ``upset_rate_rtr`` and ``upset_rate_rtr_small``
   * - A flushed output gives a full queue its room back within 37 cycles of the hold-off limit (16 to mark, 16 to release, 4 to show at ``rin_tready`` and the accepting edge), while the other output's rate under multicast traffic stays within 5% of a run without the stall
     - ``flush_beside_rtr``, with the bound alone in ``flush_release_rtr`` and ``flush_release_rtr_small`` and the rate alone in ``holdoff_flush_rtr``

The router's rows of the mutation table are M57 to M71, seven in control logic and seven in the datapath, drawn from the ingest, queue, scheduler, output, walk and host. M66 was removed when the output's pipelined read checks took its line away, and M71 was drawn in its place. Each row is a deliberate one-line bug that ``make mutants`` applies to a copy of its RTL file, and the unit test named in the row must fail on that copy. A row's line is found by its text, nearest to where it was drawn. Nine rows are caught by their test. The other five cannot change what the router does, and each is proved equivalent by a SymbiYosys job in ``dv/mutants/equiv/`` that runs the mutant beside the original from reset for 24 cycles, with later resets free. No router row is waived.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - M57
     - The walk's active flag set instead of cleared. The row was drawn where an invalid entry clears the flag, and since the walk was pipelined the nearest of the three identical lines is the reset value.
     - Equivalent in the router, because the walk issues no read for an invalid entry, and no entry is valid during a reset or just after it (proved as for M61)
   * - M58
     - The read address of the unused output slot all ones, in the small build
     - Equivalent, because that slot's read enable is tied low
   * - M59
     - The winning route's permit bit defaulting to set
     - Equivalent, because the bit is read only after a route matched, and the match has overwritten it
   * - M60
     - The queue index of an unused input slot all ones, in builds with fewer than four inputs
     - Equivalent, because a choice is loaded only for an input whose head is valid
   * - M61
     - The walk's stage 1 valid set by reset
     - Equivalent in the router. The walk then checks one word that it never read, but a find counts or poisons only through a valid queue entry, and the same job proves that the ingest and queue hold none during a reset and in the four cycles after it. The first entry can be valid six cycles after it.
   * - M62
     - The reset condition of an output's done bits inverted
     - Caught by ``tb_rtr_output``
   * - M63
     - The generate condition of an output's used ring inverted
     - Caught by ``tb_rtr_output``
   * - M64
     - The queue's next packet start pointer stuck at all ones
     - Caught by ``tb_rtr_input`` (watchdog)
   * - M65
     - An output's registered ring word stuck at all ones
     - Caught by ``tb_rtr_output``
   * - M66
     - The entry index of an output's write-back report stuck at zero
     - Removed, line gone. Caught by ``tb_rtr_output`` before.
   * - M67
     - The walk's entry loaded as all ones instead of the queue's release index
     - Caught by ``tb_rtr_output``
   * - M68
     - The read word of the global TMR_FIXES counter stuck at all ones
     - Caught by ``tb_rtr_host``
   * - M69
     - The unrouted verdict coded as the next verdict
     - Caught by ``tb_rtr_input`` (watchdog)
   * - M70
     - An output's view of one ring's read word stuck at all ones
     - Caught by ``tb_rtr_output``
   * - M71
     - The ring address in an output's first read stage stuck at zero
     - Caught by ``tb_rtr_output``

Payload system test
-------------------

``tb_system`` connects the three blocks as they sit in the payload. The detector's downlink (small build) drives router input 0, the compressor's packet output drives input 1, and the testbench drives inputs 2 and 3 with packets of its own. The router is the default build, and every wrapper is in WS_BYPASS. The bound checkers of all three blocks are compiled in, as in their own tests, so an assertion anywhere fails the run. The detector runs 16x16 frames on channel 0 and the compressor takes flat, ramp, low-noise and full-range tiles on all four channels, so its packets run from 7 to 104 words.

The testbench records every word that a router input accepts and passes it through a model of the router's input checks and route table, written from the router's part of the interface specification. Each output must carry, per input, exactly the packets routed to it in the order in which they ended at the input, with every word, start flag and ``tlast`` unchanged and the poison bit low. Nothing else may appear, and a stalled word must hold. Both outputs get random backpressure in phases, with stalls of up to 1,500 cycles that fill the queues, so admission holds the sources back. At the end the router's input, drop and output counters, STATUS and the error causes are read back and compared with the model, and the detector's and the compressor's own packet counts with what the router accepted.

.. list-table:: Route table of the system test
   :header-rows: 1

   * - Entry
     - APID, mask
     - Inputs
     - Outputs
     - Traffic
   * - 0
     - 0x0A5, 0x7FF
     - 0
     - 0
     - Detector channel 0
   * - 1
     - 0x340, 0x7FC
     - 1
     - 0 and 1
     - Compressor channels 0 to 3
   * - 2
     - 0x2F0, 0x7F0
     - 2, 3
     - none
     - Dropped as UNROUTED, ahead of entry 3
   * - 3
     - 0x200, 0x700
     - 2, 3
     - 1
     - Testbench packets
   * - 4
     - 0x400, 0x7FF
     - 2
     - 0
     - Dropped as UNPERMITTED on input 3
   * - 5
     - 0x440, 0x7C0, not valid
     -
     -
     - Default route

DEFAULT_ROUTE sends the other APIDs of input 2 to output 0 and those of input 3 to both outputs. MAX_WORDS3 is 40. Inputs 2 and 3 send every drop kind except DISABLED, packets of 2 to 256 words, bubbles inside packets and gaps between them. The model's drop counts are also compared with the drops the testbench planned, so a fault in the model cannot hide behind a matching fault in the router. On seed 1 a run takes about 14,000 cycles and routes 20 detector packets, 60 compressor packets and 66 of the testbench's own, with 72 dropped.
