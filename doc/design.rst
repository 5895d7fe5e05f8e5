Malegaon-AD design description
==============================

Malegaon-AD sits beside four imagers on a payload processor chip and decides, tile by tile, what is new. Each channel runs its own pipeline from the pixel stream to a novelty score. The channels meet only at the shared Bloom memory, the scrubber, the telemetry summarizer and the host port, and every shared resource gives each channel a guaranteed share, so a failing camera cannot take another channel's memory bandwidth or downlink budget. This page explains how the blocks fit together. The exact behaviour at the ports is in the interface specification, and the decisions found by review are in the design review.

.. code-block:: text

                      per channel (x4)
   pix  -> ingest -> encoder -> hasher -> learn -> scorer --+
            |  frame end (token decision)     ^ |            | frame record
            |                                 | v            v
            |                        +------------------+  telemetry -> tlm
            |                        |  memory: 8 banks |     ^
            |                        |  arbiter + SECDED|     |
            |                        +------------------+     |
            |                            ^        ^           |
            |                        scrubber   host <--------+-- status
            |                                     |
            +---------- events, status ---------> +  APB, AXI window, irq

   mlg_top = mlg_core inside the P1500 wrapper (WIR, WBY, WBR)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Job
   * - Pixel ingest
     - ``mlg_ingest``
     - per channel
     - AXI4-Stream slave, frame checks, dead pixels, saturation, frame settings
   * - Tile feature encoder
     - ``mlg_encoder`` with ``mlg_enc_front``, ``mlg_enc_conv1``, ``mlg_enc_maps``, ``mlg_enc_conv2`` and ``mlg_enc_weights``
     - per channel
     - Block sums, conv1, OR pool, pooled maps, conv2 with its weight memory, brightness, pacing
   * - Band hasher
     - ``mlg_hasher``
     - per channel
     - Bands, H3 hash, word index and bit positions
   * - Learning and aging control
     - ``mlg_learn``
     - per channel
     - Lookups, presence, score, inserts, filter halves
   * - Novelty scorer
     - ``mlg_scorer``
     - per channel
     - Histogram, top-16 list, trigger, latency
   * - Bloom memory
     - ``mlg_memory`` with ``mlg_arbiter`` and ``mlg_bank``
     - one, eight banks
     - Slot wheel, interlock, SECDED, read-modify-write pipeline
   * - Scrubber
     - ``mlg_scrubber``
     - one
     - Initial clear, scrub walk, clear engines
   * - Telemetry
     - ``mlg_telemetry``
     - one
     - Token buckets, packet buffers, downlink arbitration
   * - Host port
     - ``mlg_host``
     - one
     - APB registers with TMR, AXI window, watchdogs, interrupts
   * - Test wrapper
     - ``mlg_wrapper`` with ``mlg_wrapper_wir``, ``mlg_wrapper_safe`` and ``mlg_wbr_cell``
     - one, in ``mlg_top``
     - WIR, WBY, boundary register, W_SAFE forcing

RAMs, synchronizers and reset synchronizers sit behind ``mlg_ram_1p``, ``mlg_sync`` and ``mlg_reset_sync``, the only modules that name a macro or a synchronizer. Every SECDED encoder and decoder is an ``mlg_secded_enc`` or ``mlg_secded_dec`` with its data and check widths as parameters, 64 and 8 in the banks and 152 and 9 in the weight memories. Both build their columns from the code's rule at elaboration, so a new width needs no table. The shared widths, codes and field positions are in ``rtl/include/mlg_params.vh`` and the register map in ``rtl/include/mlg_regs.vh``. Every unit includes them after its parameter list.

The tile stream
---------------

A channel's units pass one stream of items: tiles, and the end and abort markers that close a frame. Every item carries the frame's settings (the fields marked S in the register map), which ingest samples at the frame's first pixel. Changing a threshold therefore never splits a frame, and no unit needs to know where the others are in the stream.

Ingest registers the AXI4-Stream inputs, checks the frame structure and replaces dead pixels. It never drops ``pix_tready``, because the throughput target requires that the camera is never stalled. The encoder owns all the buffering of a channel: a line memory, the pending stores and two pooled maps, one accumulating the current tile row while conv2 works through the finished one. Pacing releases one tile per 256 cycles, which spreads the channel's memory demand to three slots per 256 cycles in each bank. The hasher and learning control each hold one tile, and the scorer accepts a tile every cycle.

Handshakes between the per-channel units are valid and ready with AXI-Stream rules. A disabled channel is the one case where a unit may withdraw what it holds.

Interfaces between units
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - From, to
     - Signals
     - Notes
   * - ingest, encoder
     - ``ing_pix_valid``, ``ing_pix_data``, ``ing_pix_sat``, ``ing_pix_sof``, ``ing_pix_eol``, ``ing_pix_eof``, ``ing_frame_cfg``, ``ing_abort``, ``ing_abort_flags``
     - No backpressure. The encoder detects its own overrun.
   * - ingest, telemetry
     - ``ing_frame_end``
     - Two cycles after the last or aborting pixel, only for frames with a record
   * - telemetry, ingest
     - ``tlm_frame_done``
     - A summary was taken, so one frame fewer is in flight
   * - encoder, hasher
     - ``enc_out_*``: kind, signature, brightness, saturated count, tile column and row, frame settings, flags, invalid
     - Valid and ready
   * - hasher, learn
     - ``hsh_out_*``: as above, with eight word indices, eight sets of four bit positions, and the acceptance time stamp
     - Valid and ready. Learning control ORs the invalid bit into the tile's invalid flag
   * - host, encoder
     - ``hst_conv1_*``, ``hst_weight_seed``, ``hst_wcmd_*``, ``hst_wrow``, ``hst_wdata``; back ``enc_wread_*``, ``enc_weight_busy``, ``enc_weight_error``, the weight and parity event pulses
     - Commands only while the channel is disabled and idle
   * - learn, memory
     - ``ch_req_*`` and ``ch_rsp_*`` per channel and bank
     - A request is held until granted. Responses come in grant order.
   * - learn, scorer
     - ``lrn_out_*``: kind, score, invalid, brightness, tile column and row, frame settings, flags, stamp
     - Valid and ready
   * - scorer, telemetry
     - ``sco_rec_valid``, ``sco_rec_ready``, ``sco_rec``
     - One frame record: histogram, top-16 list, tile count, flags
   * - learn, scrubber
     - ``lrn_clear_start``, ``lrn_clear_half``, ``scb_clear_busy``
     - Clear of the new shadow half after a swap
   * - units, host
     - event pulses and status (``ing_err_*``, ``enc_overrun``, ``lrn_*_cnt``, ``sco_tile``, ``tlm_*_drop``, ``scb_*``)
     - The host keeps every counter

The encoder
-----------

Each channel's encoder turns a tile into its signature with a small binarized convolutional network: 2x2 block sums, conv1 with 16 3x3 filters of weights in {+1, -1}, 2x2 OR pooling to 144 bits, and conv2 with 64 filters over the whole pooled map. The first three steps run as the pixels arrive, because a tile row of 1,024 pixels cannot be held whole. Conv2 works on finished rows from a ping-pong pair of pooled maps, under the same pacing of one tile per 256 cycles as before.

.. code-block:: text

   pixels -> pair sums -> line memory -> block sums -> conv1 -> OR pairs
                                                                  |
            pending store (even conv rows, running sums) <--------+
                          |
                          v
            pooled maps (accumulating half | finished half) -> conv2 -> tile stream
                                                                 ^
                                                     weight memory (SECDED, walk, fill)

``mlg_encoder`` keeps frame tracking, the row slot, pacing, the overrun rule and the end and abort markers, as it did for release 1.0. ``mlg_enc_front`` holds the line memory, the block sums, conv1, the OR pool and the pending store, ``mlg_enc_maps`` the pooled maps, ``mlg_enc_conv2`` the second layer, and ``mlg_enc_weights`` the weight memory with its fill, walk, write-back and host commands.

Front end
~~~~~~~~~

A block sum needs two lines, so on an even line the pixel pairs are only summed and stored, and on the odd line each pair is added to the stored one. The line memory has one entry per block column (512 for 1,024 pixels) with the even line's pair sum and the two previous block rows of the current tile row. It is a single-port macro read and written on alternate cycles, which is enough because a block column needs one read and one write per two pixels.

From block row 2 onward, every block sum completes a 3x3 window together with the two stored rows and the last two columns, which sit in registers. A window stays for two cycles, so ``mlg_enc_conv1`` evaluates filters 0 to 7 in the first and 8 to 15 in the second, through four pipeline stages. It computes a as 2 * (9 * P - n * S), where P sums the taps of weight +1 and n counts them, which equals 9 * A - Sw * S and needs only one adder tree per filter beside the shared window sum S. Each of the eight lanes registers the kernel of the half it will evaluate one cycle ahead, from the column shift that starts the window. The kernels are locked while the channel is enabled, so this gives the same kernel as a select in stage 1 would, and the half select and the kernel vote stay off the row sums. Windows never cross a tile edge, so the column registers restart at every tile.

The horizontal pairs of the OR pool are combined in registers. Conv rows 0, 2 and 4 leave 48 pending bits per tile in the pending store, and rows 1, 3 and 5 OR their bits with them and write a finished pooled row into the accumulating half. The same pending word keeps the tile's running sum, saturated count and parity error flag, and the front end writes them as the tile's fourth map word when its last pixel is in. Every pooled-map word is written within 16 cycles (ENC_FRONT_DELAY) of the pixel that completes it, and the last write of a row lands at most 13 cycles after the row's last pixel. The encoder calls the row ready 16 cycles after it takes that pixel, which is the fixed delay F of the specification. The formal proof of the pooled maps relies on this contract, and the checker in ``dv/assert/mlg_enc_props_chk.sv`` asserts it of the real front end.

The pending store holds one 80-bit word per tile column in two 64x64 macros side by side, and it is accessed only at tile ends, when the pair event of a tile's last block column passes down the pipeline beside conv1. The event reads the tile's word in stage 9 (the suffix ``_s9`` in ``mlg_enc_front``), and the read data goes from the macro straight into ``fe_pend_q`` at the end of stage 10, because it comes about 5.2 ns after the clock at the slow corner. Stage 11 checks both fields, ORs the pooled bits and adds the line's segment to the running sums, and stage 12 writes the whole word back, with the pooled bits as they were read on a line that parks none. Line 15 writes nothing, because its sums go to the map. A tile column has 16 pixels per line, so tile ends are at least 16 cycles apart, and the read and the write of one tile end never meet those of the next. The port therefore needs no arbiter and the front end keeps its rate of one pixel per cycle. For example, at full rate the tile ends of tile columns 3 and 4 reach stage 9 in cycles t and t + 16, and the port is used in cycles t, t + 3, t + 16 and t + 19.

Memory layouts
~~~~~~~~~~~~~~

The harness flips bits in these memories and writes stale fields into them, so their layouts are given here. Every field carries an even parity bit over the field, its tile column u (6 bits) and bit 0 of its tile row v.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Word
   * - Line memory ``u_front.u_line_ram``
     - 512 x 44, address x / 2
     - bits 12:0 pair sum of the even line, 13 parity; 27:14 older block row, 28 parity; 42:29 newer block row, 43 parity
   * - Pending store ``u_front.u_pend_ram``
     - 64 x 80, address u
     - bits 47:0 the pooled bits of the last even conv row (bit 16 * j + f), 48 parity. Bits 78:49 the sums word below up to the previous line (its bits 29:0), 79 parity
   * - Pooled maps ``u_maps.u_map_ram``
     - 512 x 49, address {half, u, word}
     - words 0 to 2: pooled row i = word, bit 16 * j + f = Q_f[i][j], bit 48 parity. Word 3: bits 19:0 tile sum, 28:20 saturated count, 29 front-end parity error, 30 parity
   * - Weight memory ``u_weights.u_weight_ram``
     - 64 x 161, address g
     - bits 143:0 weights, 151:144 T2, 160:152 check bits

A parity error in the line memory or the pending store sets the tile's front-end error bit, and conv2 checks the map words against the tile and row it expects. A stale field from the other tile row, or a field written for a tile column one bit away, therefore shows as a parity error. This guards against an upset of the half select or of a counter that would otherwise let conv2 read a complete but old map, whose signature is already in the filter, and report a novel tile as seen. The half select, the tile-row count, conv2's tile counter and its row bit are TMR registers for the same reason.

Conv2 and the weight memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each tile conv2 reads the four map words of the finished half, then streams the 64 weight rows, one per cycle, through the SECDED decoder into an XNOR, a popcount tree and the threshold compare. The stream starts three cycles after conv2 asks for it and a tile's result is ready 73 cycles after its start, one cycle more for every map read that waits behind a front-end write. The limit is 80 cycles, well inside the 256 of pacing. Conv2 starts a tile only when the tile two before it has left the encoder, so the encoder never holds more than two finished tiles (one in conv2's result register and one in the output register), and the row's half is free once conv2 has started the row's last tile. This is the rule the overrun check uses.

The weight memory has three writers: host row writes, the fill and the write-back of a corrected row. The fill and host commands run only while the channel is disabled and not busy, so they never meet conv2, and a host write cancels a queued write-back of its row. While conv2 is idle a walk reads a row at most every 32 cycles, rows in turn, so a disabled channel's weights are checked as well. A WRITE keeps the channel weight busy for 2 cycles, a READ for 5 and a FILL for 66. A row is counted when its write-back is queued, which makes the count independent of which reader found the error first. A row that cannot be corrected is marked in a TMR mask until it is rewritten, and every tile that reads it is invalid.

Conv1's kernels and thresholds are channel registers like the others, held in ``mlg_tmr_reg`` and locked while the channel is enabled.

Worked example
~~~~~~~~~~~~~~

One tile with the reset weights of channel 0 (reset kernels, T1 = 0, rows from the fill with seed 0x3B1D0000) shows the arithmetic. Its pixels are p[y][x] = 3000 + 4 * (x + y) above the diagonal (x > y) and 600 + 4 * (x + y) elsewhere, with a saturation level of 3072, so 42 pixels are saturated.

.. code-block:: text

   block sums X[i][j]
     row 0:  4816 12048 12080 12112 12144 12176 12208 12240
     row 1:  2448  4880 12112 12144 12176 12208 12240 12272
     row 2:  2480  2512  4944 12176 12208 12240 12272 12304
     ...
     row 7:  2640  2672  2704  2736  2768  2800  2832  5264

   conv1 bits C_f[r][c], rows r = 0 to 5, and pooled Q_f[i][j], rows i = 0 to 2
     f = 0 (0x007, top row)     C 111000 111100 111110 011111 001111 000111   Q 110 111 011
     f = 1 (0x1C0, bottom row)  C 000111 000011 000001 100000 110000 111000   Q 011 101 110
     f = 2 (0x049, left column) all 0 (the +4 ramp makes a negative)
     f = 3 (0x124, right column) all 1

   pooled map M[143:0] = 0xDFF9_FBFBFBFAFFFBDFF9_FBFBFBFAFFFBDFF9

   conv2, T2 = 72 for every row
     g     0   1   2   3   4   5   6   7
     p_g  68  77  64  63  73  71  76  82
     bit   0   1   0   0   1   0   1   1

   signature 0xFD69821B2D6EE5D2, brightness 6, saturated count 42

For filter 0 at position (0, 0) the window holds block rows 0 to 2 (4816, 12048, 12080; 2448, 4880, 12112; 2480, 2512, 4944), so S = 58,320. The three top taps have weight +1, so Sw = -3 and A = 28,944 - 19,440 - 9,936 = -432. Then a = 9 * (-432) + 3 * 58,320 = 171,072, which is at least T1 = 0, so C_0[0][0] = 1: the top row is brighter than the window's mean although A alone is negative. The values were printed by the reference model (``print_tile_detail`` in ``dv/model/tile_features.cpp``).

Memory
------

The memory has eight banks of 4,096 words of 72 bits. A bank stores its data bits in ``mlg_ram_1p`` of 4,096 x 64, which synthesis maps to two ``RM_IHPSG13_1P_2048x64`` macros stacked in depth, and its check bits in one ``RM_IHPSG13_1P_4096x8``. At the slow corner the macros deliver read data about 9.1 ns after the clock, so the read data goes straight into a flip-flop at the macro and decoding starts one cycle later.

Each bank's arbiter alternates read and write cycles. A slot is one read cycle and the write cycle five cycles later, which is exactly the time the read-modify-write pipeline needs: read, register, decode and correct, merge and encode, write. The slot wheel gives each channel three slots of sixteen, which covers the paced demand of one lookup, one active insert and one shadow insert per tile with a factor of eight to spare. A slot whose owner has nothing to do goes round-robin to the channels and the scrubber, so lookups usually find a slot well before the bound.

The interlock table is the one piece of state that makes the bank safe. An access that writes is entered at its grant and leaves when its write lands, and nothing that touches a word in the table is granted. Because a slot carries at most one write and a write lands five cycles after its slot's read, the table never holds more than three entries. The Murphi model in ``dv/model/murphi/`` checks that this gives grant-order linearizability, loses no write and never deadlocks.

The scrubber
------------

After reset the scrubber clears the whole memory, because the SRAM powers up random and most random words decode as double errors. It then walks the memory one word every SCRUB_CTRL.INTERVAL cycles as a read-modify-write in its own slots. It also holds one clear engine per channel. A clear engine writes zeros in the channel's write halves and in spare ones, and its writes count against its channel's share, so a channel that clears cannot slow down another.

Telemetry
---------

The token decision of a frame is taken two cycles after ingest accepts the frame's last pixel. This is the only point where the channel's own pixel timing is known independently of memory arbitration, which is why a flooding channel cannot change whether another channel's summary is sent. The record arrives later from the scorer and is paired with its decision in frame order. Each channel has a one-packet buffer, and the downlink takes whole packets round-robin. The output register raises ``tlm_tuser`` with the first word of each packet. A core reset cuts the packet on the downlink without a last word, and the start flag lets a receiver drop that packet and still receive the next one whole.

Telemetry takes a record as soon as its decision is there, whether or not the buffer is free, so the downlink never backs up into the channel. A frame's marker in the encoder and its decision in telemetry therefore only wait for the frame's own last tiles, and normally the summary is gone before the next frame has its first tile row. Both queues hold four frames. As a guard against a channel that a slot table starves of memory slots, ingest counts the frames between their first complete tile row and the telemetry hand-over and drops a fifth at the end of its first tile row, before the encoder has any of it. The frame is counted as an overrun, and no record can ever be paired with another frame's decision.

Host port
---------

Every configuration field and every piece of persistent control state (channel enable and mode, active half, aging state, degraded and trigger state) sits in ``mlg_tmr_reg``: three copies, a majority vote, and a refresh that writes the voted value back every cycle. Each copy is its own preserved instance, because synthesis would otherwise merge three registers that always hold the same value. Learning control keeps all its aging state and the active half in one such register, so an upset anywhere in it is counted once in TMR_FIXES. Geometry, seeds, partition, bands and k are locked while a channel is enabled or busy, so a running pipeline never sees them change.

The APB front end decides every access at the edge that ends its setup phase. It decodes the address, selects the read word, checks a write against its value and the lock state, and loads PREADY, PSLVERR and PRDATA into flip-flops, so an access still takes two cycles. The lock state comes from host flip-flops only: the channel and encoder register blocks register the busy flags of the encoder, learning control, the memory, the clear engine and the weight memory as they arrive, and the partition checks work on the stored fields. No path runs from a unit's pipeline to an APB output within one cycle, which is the path that limited the default build's layout before. The cost is that BUSY and WEIGHT_BUSY show a unit's state one cycle late. An accepted CLEAR or weight command sets a pending flag at once, which holds the lock until the registered flag of the unit takes over, so the lock never opens early. The register blocks count the TMR corrections of each cycle with one shared ``mlg_popcount``, and the global block adds up their counts for TMR_FIXES.

Test wrapper
------------

``mlg_top`` places ``mlg_core`` inside the P1500 wrapper. Every functional bit passes one ``mlg_wbr_cell``, which holds a shift flip-flop that also captures, an update flip-flop, and a multiplexer that hands on either the functional value or the update stage. The cells form a single chain, built by ``mlg_wrapper_chain`` over two vectors that pack the inputs and the outputs in the order of the specification (440 cells in the default build, 377 in the small one). The compressor's and the router's wrappers use the same chain module with their own widths. ``mlg_wrapper_wir`` holds the WIR, WBY and the serial output, decodes the instruction and gates the three enables. All of this runs on ``wrck`` and is reset by ``wrstn`` alone, so a core reset never loses the instruction.

The test instructions switch the cell multiplexers from two select flip-flops that are loaded at the WIR update, so no decode of the instruction bits can glitch while the WIR changes. We do not synchronize these selects, because in WS_EXTEST, WS_INTEST_RING and W_CLAMP the controller stops ``clk`` and pulses it once per update, so there is nothing for a synchronizer to resolve. The core has seen test values by then anyway and must be reset before functional use.

W_SAFE is different, because it has to work with ``clk`` running under traffic. ``mlg_wrapper_safe`` passes its select through ``mlg_sync`` and drives one force signal that gates every valid and ready line on both sides of the wrapper. At any ``clk`` edge a handshake is therefore either allowed on both sides or on neither, and the AXI master and the core never disagree about a beat. The forcing sits on the core side of the cells, so in WS_INTEST_RING an output cell captures what the pins would show. The test selects also switch the forcing and the APB hold off, so in a test instruction the core sees the update stages from the first ``clk`` pulse, even right after W_SAFE or a core reset.

APB has no valid and ready pair that could simply be cut. ``mlg_wrapper_safe`` keeps a flag that is set while the core has an access open (from the cycle in which it sees PSEL until PREADY in the access phase), and holds APB only while the flag is clear. When W_SAFE ends the hold drops at once, and for one cycle PENABLE is masked towards the core and PREADY towards the pins. A host that has been waiting in its access phase thus gives the core a proper setup phase followed by the access phase, and a write lands exactly once. For example, a write started two cycles after W_SAFE took effect completes at the second edge after W_SAFE ends.

The W_SAFE synchronizer is set by ``rst_n`` rather than cleared, and the forcing also stays on while the core's synchronized reset is low. That reset comes from the one reset synchronizer in ``mlg_top``, which feeds both the core and the wrapper. The hold therefore never ends while the core is still in reset, even when the two synchronizers resolve a late release one edge apart, and in W_SAFE no gap opens. Outside W_SAFE nothing of this shows at the pins, because the core holds all its valid and ready outputs low in reset. The same mechanism gives an APB access that was open at the core when the reset came a fresh setup phase afterwards. ``wrstn`` does not touch the synchronizer: it only returns the WIR to WS_BYPASS, and the forcing then ends through the two ``clk`` edges like any instruction change, never in the middle of a cycle.

The paths from the ``wrck`` flip-flops into the ``clk`` domain and back (WIR to the cell multiplexers, update stages to the core, core outputs to the capture) are test-mode paths: they are static while ``clk`` runs freely and are used only with ``clk`` stopped. The only crossing in functional operation is the W_SAFE select into ``mlg_sync``. The constraints therefore cut every path between ``wrck`` and ``clk`` except that one, and bound its data path to half a ``clk`` period, so a new select always reaches the first synchronizer flip-flop before the second ``clk`` edge after the WIR update.

Timing
------

The core clock is 96 MHz (10.417 ns). The paths that set it are the macro read (about 9.1 ns to the flip-flop at the macro), the SECDED decodes of 72 and 161 bits, the conv1 compare, the conv2 popcount and the APB read multiplexer. Each is given a pipeline stage of its own.

The constraints of the three tops in ``syn/`` are the only ones. In a top, ``rst_n`` only reaches the reset synchronizer and the W_SAFE synchronizer, so its path is cut. When ``mlg_core`` or a unit is synthesized alone with them, ``rst_n`` keeps its port budget, and the synchronous release that the core expects is timed for recovery and removal.

Two loops are shortened without changing any latency. The hasher uses the same 68 generator rows for every tile, so it computes each cycle's six rows a cycle ahead: the acceptance rows from the seed in every cycle, and the rows of each step from the last row of the cycle before. The accumulators then see only registered rows. The token bucket sums the level with and without the packet charge in parallel, each with its clip test folded into one three-input sum (the sign of L + step - depth - 1), and the frame end only picks one result at the end of the cycle.

.. list-table::
   :header-rows: 1

   * - Tile-to-score latency step
     - Cycles
   * - Hash (68 rows, six per cycle)
     - 12
   * - Request
     - 1
   * - Slot wait
     - 13
   * - Interlock
     - 12
   * - Read and decode
     - 5
   * - Score
     - 2
   * - Total (limit 64)
     - 45

Lossless tile compressor
------------------------

The compressor is a separate block with its own top, ``mlg_cmp_top``, and shares with the detector only common units: the SECDED encoder and decoder, ``mlg_tmr_reg``, the saturating counters, the reset synchronizer and the wrapper's WIR, cell and W_SAFE units. Its RAM is the packet ring behind ``mlg_ram_2p``, the two-port counterpart of ``mlg_ram_1p``.

.. code-block:: text

   til -> ingest -> predict -> coder ------------> packer -> packet ring -> packetizer -> pkt
          checks    MED,      costs, select (TMR),  bit       512 x 39     header, ECC,
          raw CRC   mapping   block store, form     accum.    SECDED       error control
            |                                                  ^    queue (TMR) ^
            +------ admission: room for 99 words and an entry -+----------------+
   APB -> host (TMR registers, counters, causes, hold-off) -> irq_error, irq_event

   mlg_cmp_top = mlg_cmp_core inside its P1500 wrapper (162 cells)

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Ingest
     - ``mlg_cmp_ingest``
     - Input states, descriptor and beat checks, drops by kind, raw-pixel CRC (32 bits per cycle), ``til_tready``
   * - Predictor
     - ``mlg_cmp_predict``
     - MED prediction and the bounded mapping for both pixels of a beat in two stages, with the previous tile row in an 8-beat shift register
   * - Coder
     - ``mlg_cmp_coder`` with ``mlg_cmp_cost``, ``mlg_cmp_gamma``, ``mlg_cmp_select``, ``mlg_cmp_store`` and ``mlg_cmp_form``
     - Option costs as the δ arrive, the choice in TMR, the double-buffered block store with parity, zero-block runs and code forming in pieces of up to 64 bits
   * - Packer
     - ``mlg_cmp_packer``
     - Bit accumulator, one 32-bit word per cycle, padding, the cut at 99 words
   * - Packet unit
     - ``mlg_cmp_packet`` with ``mlg_cmp_queue`` and ``mlg_cmp_send``
     - Ring with SECDED, admission room, packet queue in TMR, packetizer with header, correction and error control, the walk of waiting words
   * - Host
     - ``mlg_cmp_host``
     - APB4, TMR configuration, 32-bit counters, causes, interrupts and the hold-off count
   * - Wrapper
     - ``mlg_cmp_wrapper``
     - WIR, WBY and 162 boundary cells, W_SAFE forcing with the APB hold

Items and end markers
~~~~~~~~~~~~~~~~~~~~~

Ingest, predictor, coder and packer pass one stream per stage. In each cycle a stage can hand on an item (a beat, a code piece or a code word) and an end marker, which closes a tile as good or dropped and carries its descriptor and raw-pixel CRC. When both come in one cycle, the end belongs to the same tile and follows the item. Every admitted tile gets exactly one end marker at every stage, also a tile dropped before its first pixel, so the packet unit can count open tiles without knowing where a drop happened. Nothing in front of the coder's block store has a ready signal. The coder waits for the packer inside a block period but never longer, which its checker asserts, and the packet unit takes every word, because admission reserved room for it.

Ingest decides everything at the edge that accepts a beat, against its state and the registers before that edge, and its outputs leave from registers one cycle later. The CRC takes every pixel beat unconditionally, because a beat that fails a check drops the tile anyway and the next descriptor restarts the CRC. ``til_tready`` is the only combinational path from an input: it is ``~til_tuser | pkt_room`` while enabled, with ``pkt_room`` from a flip-flop.

Coder
~~~~~

A block arrives in 8 cycles, two δ per cycle. ``mlg_cmp_cost`` accumulates, per block, the sum for the fundamental sequence, the sums of δ >> k for k = 1 to 10, the second-extension sum of γ + 1 over the pairs (from the small γ table in ``mlg_cmp_gamma``, with a flag for a pair sum of 32 or more) and an all-zero flag. Every cost is complete one cycle after the block's last beat, and ``mlg_cmp_select`` compares them in one cycle, in table order so that the lower ID wins a tie, and holds the choice in a TMR register.

The δ are written into ``mlg_cmp_store``, two halves of 16 values with one even parity bit each, which alternate per block. The former (``mlg_cmp_form``) copies a nonzero block's half in one cycle when it takes the block, checks parity on that read and works from its own copy. We added the copy because a block of 196 to 217 bits takes about seven cycles to leave through a 32-bit packer, so the half would otherwise be overwritten before the block is coded. A block that fails parity is coded with no compression from the values read, so its code can never exceed its budget. The option of the block being formed is TMR-held as well, together with the number of pieces that follow its fundamental sequences (remainders or raw values), which the former decodes before the write because that count decides where the block's code ends. An all-zero block only increments the run count, and the run's code goes out in front of the next nonzero block, or at the tile end.

The former emits the block as pieces of up to 64 bits: the run code and ID with the first values, then the fundamental sequences, then the remainders. It needs at most seven cycles and two packer waits per block. From the edge that accepts a tile's last beat to the packer's end marker takes at most 14 cycles.

Packer and packet unit
~~~~~~~~~~~~~~~~~~~~~~

The packer appends pieces to a bit accumulator and writes a word as soon as 32 bits are there, also in the cycle the piece arrives. At a good end it flushes the last word with zero padding. It counts the words of a tile and cuts it after 99, which it reports in the end marker as poison with a code length of 3,168 bits. A drop end discards the accumulator.

The packet unit writes each word at the ring's write pointer with its 7 check bits. At a good end it pushes a queue entry with the tile's start address, word count, channel and valid flag in TMR, and the descriptor, code length, raw CRC and poison flag under one parity bit. At a drop end it moves the write pointer back to the tile's first word. The room flag counts open tiles (each holding 99 words and an entry) and the words and entries of waiting packets, and it is two flip-flops, so that a descriptor admitted in the cycle before cannot be counted twice.

The packetizer takes the oldest entry, reads its words through the ring's read port (registered at the macro, decoded in the next stage), and sends the four header words, the code words and the error control word from a short prefetch buffer, so the packet leaves in one burst under backpressure. The error control CRC runs 32 bits per cycle on the words as they leave, and is inverted at the end when the packet is poisoned. The APID and sequence count are taken at the edge that presents the first word. In cycles in which the packetizer does not read, the read port walks the waiting words, and a corrected word is written back through the write port in a cycle in which the packer does not write, unless the packetizer has already reached that word. A read and a write of one address never meet in one cycle, which the RAM's checker asserts.

The ring's two macros are a 512x32 and a 512x8 two-port part, with the packer side on port A and the packetizer on port B. Their read data is registered with no logic in front of the flip-flops, as in the detector.

Host
~~~~

``mlg_cmp_host`` registers every response at the setup edge, so PRDATA and PREADY come from flip-flops, PSLVERR is tied low, and no path runs from a unit into an APB output. Counters are ``mlg_sat_counters`` of 32 bits, and the TMR fixes of all units are summed per cycle by a population count. The hold-off count runs on the core's view of ``pkt_tvalid`` and ``pkt_tready`` and stops while the wrapper's force signal is high.

Worked tile code
~~~~~~~~~~~~~~~~

We follow one small tile through prediction, mapping, the choice of options and the packer. The tile is flat at 812 in rows 0 to 9, except for one spike of 830 at row 6, column 9. Rows 10 to 15 are a gentle ramp: row r holds 812 + 2(r - 9) + k / 4 at column k (integer division). The descriptor is channel 1, frame 0x2A7, tile row 12, tile column 33, score 9. All figures in this section were produced by the reference model of the compressor's verification environment.

Prediction and mapping
^^^^^^^^^^^^^^^^^^^^^^

The flat rows predict themselves exactly, so their δ are all zero. The spike shows in three places: at the spike itself, at its right neighbour (whose left neighbour a is now the spike), and at the pixel below it (whose upper neighbour b is the spike). Only the columns that are not zero are shown.

.. list-table::
   :header-rows: 1

   * - Pixel (r, k)
     - x
     - a, b, d
     - p
     - Δ
     - θ
     - δ
   * - (6, 9)
     - 830
     - 812, 812, 812
     - 812
     - 18
     - 812
     - 36
   * - (6, 10)
     - 812
     - 830, 812, 812
     - 830
     - -18
     - 830
     - 35
   * - (7, 9)
     - 812
     - 812, 830, 812
     - 830
     - -18
     - 830
     - 35

In the ramp, column 0 predicts from the pixel above and sees a step of 2 (δ = 4), and each fourth column steps up by 1 from its left neighbour (δ = 2). Inside each group of four columns the prediction is exact. Row 10 is typical of rows 10 to 15:

.. list-table:: Row 10
   :header-rows: 1
   :stub-columns: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - x
     - 814
     - 814
     - 814
     - 814
     - 815
     - 815
     - 815
     - 815
     - 816
     - 816
     - 816
     - 816
     - 817
     - 817
     - 817
     - 817
   * - p
     - 812
     - 814
     - 814
     - 814
     - 814
     - 815
     - 815
     - 815
     - 815
     - 816
     - 816
     - 816
     - 816
     - 817
     - 817
     - 817
   * - δ
     - 4
     - 0
     - 0
     - 0
     - 2
     - 0
     - 0
     - 0
     - 2
     - 0
     - 0
     - 0
     - 2
     - 0
     - 0
     - 0

Options per block
^^^^^^^^^^^^^^^^^

Blocks 0 to 5 and 8 to 9 are all zero and form two zero-block runs. The first run is ended by block 6 and the second by block 10, and each run code goes in front of the block that ended it. The table gives the cost in bits of the candidates that matter. Second extension is out for blocks 6 and 7, because a pair sums to 36 or 35, which is above 31. Split with k from 4 to 10 costs more than k = 3 in every block here.

.. list-table::
   :header-rows: 1

   * - Block
     - SE
     - FS
     - k = 1
     - k = 2
     - k = 3
     - NC
     - Option
     - Bits
   * - 0 to 5
     -
     -
     -
     -
     -
     -
     - run of 6
     - 11
   * - 6
     - out
     - 91
     - 71
     - 69
     - 76
     - 196
     - k = 2
     - 69
   * - 7
     - out
     - 55
     - 53
     - 60
     - 72
     - 196
     - k = 1
     - 53
   * - 8 to 9
     -
     -
     -
     -
     -
     -
     - run of 2
     - 7
   * - 10 to 15 (each)
     - 32
     - 30
     - 41
     - 53
     - 68
     - 196
     - FS
     - 30

Block 10 shows how close the options can be. Its four pairs (4, 0), (2, 0), (2, 0) and (2, 0) cost 11 + 4 + 4 + 4 bits in second extension, and its four empty pairs 1 bit each, 5 + 27 = 32 in all. The fundamental sequence sends 16 ones and 10 zeros after its 4-bit ID, 30 bits.

The code
^^^^^^^^

The code is the reference sample 812 in 12 bits, the run of 6, blocks 6 and 7, the run of 2 and blocks 10 to 15: 12 + 11 + 69 + 53 + 7 + 6 x 30 = 332 bits, which fill 11 code words with 20 bits of padding. The first three words break down as follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 0 to 11
     - 0011 0010 1100, the reference sample 812
   * - 12 to 22
     - 00000 then 000001, a run of 6 blocks (FS(5))
   * - 23 to 26
     - 0011, split with k = 2
   * - 27 to 59
     - FS(δ >> 2) for block 6: nine times 1, then FS(9) and FS(8), then five times 1
   * - 60 to 91
     - the low 2 bits of the 16 values, all 00 except 11 for δ = 35 at column 10
   * - 92 to 95
     - 0010, split with k = 1, the start of block 7

::

   word  1  0x32C0027F    word  5  0x80200110    word  9  0xF3CF10F3
   word  2  0xF00403F0    word  6  0xF3CF3C43    word 10  0xCF3C43CF
   word  3  0x0000C002    word  7  0xCF3CF10F    word 11  0x3CF00000
   word  4  0xFF80003F    word  8  0x3CF3C43C

The packet
^^^^^^^^^^

With N = 11 the packet has 16 words, and its packet data length field is 4 x 16 - 7 = 57 (0x39). Channel 1 has its reset APID 0x7E1, and this is its first packet since reset, so its sequence count is 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Value
     - Content
   * - 0
     - 0x0FE1C000
     - version, type, secondary header flag and APID 0x7E1, then sequence flags 11 and count 0
   * - 1
     - 0x003912A7
     - packet data length 57, descriptor bits 31:16
   * - 2
     - 0x3219014C
     - descriptor bits 15:0, code length 332
   * - 3
     - 0x6A7B0000
     - CRC-16 of the raw pixels, zero
   * - 4 to 14
     - code words 1 to 11
     -
   * - 15
     - 0x0000AAAC
     - error control word, the CRC-16 of words 0 to 14

Downlink packet router
----------------------

The router is the third block, with its own top, ``mlg_rtr_top``. It shares with the other two the SECDED encoder and decoder (64 data bits and 8 check bits, as in the Bloom memory), ``mlg_tmr_reg``, the saturating counters, the population count, ``mlg_ram_2p``, the reset synchronizer and the wrapper's WIR, chain, cell and W_SAFE units. Everything else is per input or per output, so the inputs meet only in the outputs' time.

.. code-block:: text

   rin[i] -> ingest[i] --- port A ---> ring[i] 512 x 72 --- port B ---> output[o] -> rout[o]
             framing,      (walk[i]:   SECDED          (walk[i]:        buffer, SECDED,
             checks,        ingest      2 x 32 + 8      slot phase o,   TMR output register,
             route lookup   first,      two-port        walk in free    hold-off and flush
                |           write-backs macros          slots)              ^
                v           in the gaps)                                    |
             queue[i]: 16 entries (TMR), ring pointers, send pointer per output
                |      release when every done bit is set                   |
                +---- heads of every queue ---> sched[o]: deficit round robin (TMR)
   APB -> host (TMR registers, route table, refusals, counters, causes) -> irq_error, irq_event

   mlg_rtr_top = mlg_rtr_core inside its P1500 wrapper (308 cells, 199 in the small build)

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Job
   * - Ingest
     - ``mlg_rtr_ingest``
     - one per input
     - Input states, header and length checks, route lookup, drops by kind, ring word pairs with check bits, ``rin_tready``
   * - Queue
     - ``mlg_rtr_queue``
     - one per input
     - Ring write, start and release pointers, room, 16 entries with done bits, a send pointer per output with the close sweep, release
   * - Scheduler
     - ``mlg_rtr_sched``
     - one per output
     - Deficit round robin over the queue heads, one choice held ahead of the output
   * - Output
     - ``mlg_rtr_output``
     - one per output
     - Ring reads in its slot phase, a four-entry buffer with check bits, correction, the TMR output register voted at the port, hold-off and flush
   * - Walk
     - ``mlg_rtr_walk``
     - one per input ring
     - Port A and port B arbitration, the scrub walk of waiting words, a write-back queue of two, counting each correction once
   * - Host
     - ``mlg_rtr_host`` with ``mlg_rtr_host_regs``
     - one
     - APB4, TMR configuration and route table, refusals, counters, causes, interrupts
   * - Wrapper
     - ``mlg_rtr_wrapper``
     - one
     - WIR, WBY and the boundary chain, W_SAFE forcing with the APB hold

Inputs
~~~~~~

The ingest registers a word as it is accepted, frames and checks it in the next cycle, and hands its ring write, entry push or drop to the queue one cycle later. The route table is compared with word 0's APID while word 0 is framed, the lowest matching entry is picked in the next cycle, and the verdict joins the checks of word 1, so an unpermitted or unrouted packet is dropped at word 1 like a length error. Words are paired into ring words with their check bits, and a drop simply moves the write pointer back to the packet's start, so the next packet overwrites the dropped one.

The check bits are taken as a word is accepted, once for each half of a ring word, and a pair's bits are the XOR of its halves' bits, because the code is linear. An upset in a staged word is then a single error in the ring word, which is corrected when the word is read. The stage data registers load on every accepted word, and only the TMR control bits decide what is written, which keeps the word's header checks off the enables of the 72-bit stage.

A packet reserves its queue entry and MAX_WORDS of ring at its start flag. The reservation count is rebuilt every cycle from the ingest's TMR state (the open packet and one whose end is still in the pipeline), rather than kept as a counter fed by pulses, because a single upset in such a pulse would leak an entry for good. ``rin_tready`` between packets is a registered room flag. Inside a packet it is always high, because the reservation already covers the largest packet.

A good end writes the entry at the tail two cycles after the last word, in the same cycle as the last ring write, so an output can read the packet from the next cycle on. Each output has its own send pointer into the queue. It stops at an entry that is destined for that output and not done for it, and passes over the others one per cycle. While the output is closed, the same pointer marks every entry it passes as done, which is the close sweep, and an entry written while the output is closed gets its done bit at once. The entry at the release index leaves the queue as soon as all its done bits are set, one per cycle, and its ring words become free.

Outputs
~~~~~~~

The scheduler registers the heads of every queue and takes one in the next cycle when its choice register is empty and the output is open. It prefers the turn input's head while that fits the input's deficit. Otherwise the turn ends, and the next input in order with a packet waiting starts its turn by adding its quantum to the deficit it kept. An input keeps what is left when its turn ends on a packet that does not fit, and drops it when nothing of it waits, so a backlogged input gets its quantum per turn whatever its packet lengths. For example, with a quantum of 256 and packets of 200 words, an input keeps 56, 112 and 168 words after its first three turns, each with one packet, and sends two packets in the fourth. Each input has its own TMR deficit of 13 bits, since a kept rest of up to 255 words plus a quantum of up to 4,095 does not fit in 12. Whether each head fits its input's deficit is compared as the head register takes the head, a cycle ahead of the choice. A deficit changes only at a take, which is followed by a settle cycle, or when a turn ends, which leaves no turn to go on with, so the registered compare is never stale where it is used. The queue shows, beside each head, whether a packet for the output waits at or behind its send pointer. A queue that is still passing over another output's entries has such a packet pending but no head yet, and the scheduler then waits for it instead of ending the turn. The choice waits in a TMR register until the output starts it.

The output reads one ring word per read, in cycles where the slot phase equals its index, so each output has half of every ring's read port and the two outputs never meet. Read data is registered straight from the macro and written into a four-entry buffer with its check bits in the next stage, and it is corrected as it loads the output register. Beside the buffer, the check bits of the word read are recomputed in that stage and the syndrome is decoded in the next. A single error goes to the walk of its ring, which registers it four cycles after the read was issued, and a double error reaches the queue in the same cycle. Up to three packets can be open at once, from the one at the port to the one being read, so 2-word packets can follow each other without a gap. Whether the buffer has room for one more read is a TMR flag registered from the next pointers, so a read decision starts from flip-flops, and each buffer entry has its own check, so that the head pointer selects a syndrome rather than feeding an encoder. A backlogged output therefore sends a packet of L words in at most L + (L mod 2) cycles. The output register (data, start, poison, last and valid) is three copies with the vote at the port, so an upset during a long hold-off never changes a presented word.

The hold-off count runs on the core's view of the handshake and stops while the wrapper forces it. We keep it plus one and compare it with the limit in two halves, so the flush decision has no carry across all 24 bits. At the limit the output raises its closed level, hands back every open packet and its choice as done (one per cycle), and keeps the presented word until it is accepted. When that word is a packet's last, the packet is not cut, but it is handed back as done in the flush's first cycle like the others, so its entry never waits for a receiver that may be dead. We tell it apart by the load state, which still marks the front packet wholly loaded in that cycle, and keep it out of FLUSHEDo. Its word stays in the output register and counts as a sent packet if it is accepted.

Ring ports and upsets
~~~~~~~~~~~~~~~~~~~~~

Each ring is two 512x32 and one 512x8 two-port macros (256-word parts in the small build). Port A writes and port B reads, and the walk of each ring owns both. Port B goes to the output whose slot phase it is, and in the slots no output takes, the walk reads the words of the valid entries, oldest first. Single errors found by an output or by the walk enter a write-back queue of two. A find is counted only when its address is not already pending or just written back, so a word read by both outputs counts once. Write-backs go on port A in cycles that the ingest leaves free, never to an address that port B may read in the same cycle, and a write-back whose word has been released or rewritten meanwhile is dropped. The addresses that port B may read are taken from flip-flops rather than from the reads themselves, because an output's read depends on its port's ready and would put the macros' write enable at the end of a long path. They are the next ring word of the packet that the slot's output is reading, or the start of its chosen packet when it reads none, and the walk's own position. A write-back to one of them waits. A slot takes its address when a find is queued and its data one cycle later, so that the stale checks set two flags rather than the enables of 144 data bits, and it cannot be written back in that cycle. A double error found by the walk or an output sets the entry's poisoned flag, and the queue counts the flag's rising edge, so a packet counts once in UNCORRECTABLE.

The header fields of words 0 and 1 are checked from the ingest's word register in the cycle after they are accepted, without correction, so an upset of such a field in that one cycle can drop the packet or send it to the wrong output. The words themselves reach the ring with check bits taken before the register, so their stored copy stays correctable.

Host
~~~~

``mlg_rtr_host_regs`` holds the configuration and route table in TMR registers, and checks a MAX_WORDS or QUANTUM write against the stored fields and the queue state at the edge that ends the setup phase. ``mlg_rtr_host`` registers the read word, PREADY and PSLVERR at the same edge, as in the other two blocks, and keeps the 32-bit counters, whose increments are registered first, the TMR fix sum of every unit and the interrupt causes.

Example
~~~~~~~

The table below is taken from the trace that ``tb_rtr_example`` prints. That testbench runs ``mlg_rtr_core`` of the default build, sets up three route entries by APB (APID 0x0A5 from input 0 to output 0, APIDs 0x340 to 0x343 from input 1 to both outputs, APIDs 0x200 to 0x2FF from input 2 to output 1), writes 16 to HOLDOFF1 and enables the flush event. Output 0 is always ready, and output 1's ``rout_tready`` is held low until the flush shows at ``irq_event``. In cycle 0 every input takes the first word of a packet: A (4 words) on input 0, the multicast packet B (6 words) on input 1 and C (4 words) on input 2. A row gives what the ports and the queues show during that cycle, so a word listed there is accepted at the edge that ends the cycle. A0 is word 0 of packet A, A3 its word 3, and so on.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Inputs
     - Valid entries, inputs 0, 1, 2
     - Output 0
     - Output 1
     - Queues and flush
   * - 0
     - A0, B0, C0
     - 0, 0, 0
     -
     -
     -
   * - 3
     - A3 and C3 (last)
     - 0, 0, 0
     -
     -
     -
   * - 5
     - B5 (last)
     - 0, 0, 0
     -
     -
     -
   * - 6
     -
     - 1, 0, 1
     -
     -
     -
   * - 8
     -
     - 1, 1, 1
     -
     -
     -
   * - 12
     -
     - 1, 1, 1
     - A0 presented and accepted
     -
     -
   * - 13
     -
     - 1, 1, 1
     -
     - C0 presented, not accepted
     -
   * - 15
     -
     - 1, 1, 1
     - A3 (last)
     - C0 held
     -
   * - 16
     -
     - 1, 1, 1
     - B0
     - C0 held
     -
   * - 17
     -
     - 1, 1, 1
     -
     - C0 held
     - A released
   * - 21
     -
     - 0, 1, 1
     - B5 (last)
     - C0 held
     -
   * - 28
     -
     - 0, 1, 1
     -
     - C0 held, 16th stalled edge
     - Output 1 flushes
   * - 30
     -
     - 0, 1, 1
     -
     - C0 held
     - ``irq_event`` high
   * - 31
     -
     - 0, 1, 1
     -
     - C0 held
     - C released
   * - 32
     -
     - 0, 1, 0
     -
     - C0 held
     - B released
   * - 34
     -
     - 0, 0, 0
     -
     - C0 accepted
     -

The entries of A and C are written at the edge that ends cycle 5, two cycles after their last words, and B's follows two cycles after its own. Both outputs are idle when the packets arrive, so A0 is presented 8 cycles and C0 9 cycles after the edge that accepted the packet's last input word, within the 10 cycles that the specification allows. Output 0 sends A and then B with no gap between them. A's entry leaves its queue in cycle 17, once output 0 has accepted its last word, because A has no other destination.

Output 1 presents C0 in cycle 13 and stalls. At the edge that ends cycle 28 its hold-off count reaches 16 and the output flushes. C, which it had begun to send, and B, of which it had presented nothing, are both given up for output 1. B had left output 0 in cycle 21 but waited in its queue for output 1, so its entry leaves only after the flush, one cycle after C's. Note that C0 stays on the port, unchanged, until the testbench raises ``rout_tready`` in cycle 34. The receiver then sees C0 without a last word and drops it at the next start flag.

At the end the testbench reads the counters back. PACKETS_OUT0 is 2 and WORDS_OUT0 10, PACKETS_OUT1 is 0, WORDS_OUT1 is 1 (the held C0), FLUSHED1 is 2 and FLUSHES1 is 1, and STATUS shows every input empty and both outputs open. The testbench checks every packet at an output word by word against what its input sent, the latency at an idle output, and these counters against what it saw at the ports.
