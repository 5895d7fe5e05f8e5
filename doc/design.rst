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
     - ``mlg_encoder``
     - per channel
     - Column sums, mean removal, 64 projections, brightness, pacing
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

RAMs, synchronizers and reset synchronizers sit behind ``mlg_ram_1p``, ``mlg_sync`` and ``mlg_reset_sync``, the only modules that name a macro or a synchronizer. The shared widths, codes and field positions are in ``rtl/include/mlg_params.vh`` and the register map in ``rtl/include/mlg_regs.vh``. Every unit includes them after its parameter list.

The tile stream
---------------

A channel's units pass one stream of items: tiles, and the end and abort markers that close a frame. Every item carries the frame's settings (the fields marked S in the register map), which ingest samples at the frame's first pixel. Changing a threshold therefore never splits a frame, and no unit needs to know where the others are in the stream.

Ingest registers the AXI4-Stream inputs, checks the frame structure and replaces dead pixels. It never drops ``pix_tready``, because the throughput target requires that the camera is never stalled. The encoder owns all the buffering of a channel: two column-sum memories, one accumulating the current tile row while the projection engine works through the finished one. Pacing releases one tile per 256 cycles, which spreads the channel's memory demand to three slots per 256 cycles in each bank. The hasher and learning control each hold one tile, and the scorer accepts a tile every cycle.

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
     - ``enc_out_*``: kind, signature, brightness, saturated count, tile column and row, frame settings, flags
     - Valid and ready
   * - hasher, learn
     - ``hsh_out_*``: as above, with eight word indices, eight sets of four bit positions, and the acceptance time stamp
     - Valid and ready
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

The token decision of a frame is taken two cycles after ingest accepts the frame's last pixel. This is the only point where the channel's own pixel timing is known independently of memory arbitration, which is why a flooding channel cannot change whether another channel's summary is sent. The record arrives later from the scorer and is paired with its decision in frame order. Each channel has a one-packet buffer, and the downlink takes whole packets round-robin.

Telemetry takes a record as soon as its decision is there, whether or not the buffer is free, so the downlink never backs up into the channel. A frame's marker in the encoder and its decision in telemetry therefore only wait for the frame's own last tiles, and normally the summary is gone before the next frame has its first tile row. Both queues hold four frames. As a guard against a channel that a slot table starves of memory slots, ingest counts the frames between their first complete tile row and the telemetry hand-over and drops a fifth at the end of its first tile row, before the encoder has any of it. The frame is counted as an overrun, and no record can ever be paired with another frame's decision.

Host port
---------

Every configuration field and every piece of persistent control state (channel enable and mode, active half, aging state, degraded and trigger state) sits in ``mlg_tmr_reg``: three copies, a majority vote, and a refresh that writes the voted value back every cycle. Each copy is its own preserved instance, because synthesis would otherwise merge three registers that always hold the same value. Learning control keeps all its aging state and the active half in one such register, so an upset anywhere in it is counted once in TMR_FIXES. Geometry, seeds, partition, bands and k are locked while a channel is enabled or busy, so a running pipeline never sees them change.

Test wrapper
------------

``mlg_top`` places ``mlg_core`` inside the P1500 wrapper. Every functional bit passes one ``mlg_wbr_cell``, which holds a shift flip-flop that also captures, an update flip-flop, and a multiplexer that hands on either the functional value or the update stage. The cells form a single chain, generated over two vectors that pack the inputs and the outputs in the order of the specification (439 cells in the default build, 376 in the small one). ``mlg_wrapper_wir`` holds the WIR, WBY and the serial output, decodes the instruction and gates the three enables. All of this runs on ``wrck`` and is reset by ``wrstn`` alone, so a core reset never loses the instruction.

The test instructions switch the cell multiplexers from two select flip-flops that are loaded at the WIR update, so no decode of the instruction bits can glitch while the WIR changes. We do not synchronize these selects, because in WS_EXTEST, WS_INTEST_RING and W_CLAMP the controller stops ``clk`` and pulses it once per update, so there is nothing for a synchronizer to resolve. The core has seen test values by then anyway and must be reset before functional use.

W_SAFE is different, because it has to work with ``clk`` running under traffic. ``mlg_wrapper_safe`` passes its select through ``mlg_sync`` and drives one force signal that gates every valid and ready line on both sides of the wrapper. At any ``clk`` edge a handshake is therefore either allowed on both sides or on neither, and the AXI master and the core never disagree about a beat. The forcing sits on the core side of the cells, so in WS_INTEST_RING an output cell captures what the pins would show. The test selects also switch the forcing and the APB hold off, so in a test instruction the core sees the update stages from the first ``clk`` pulse, even right after W_SAFE or a core reset.

APB has no valid and ready pair that could simply be cut. ``mlg_wrapper_safe`` keeps a flag that is set while the core has an access open (from the cycle in which it sees PSEL until PREADY in the access phase), and holds APB only while the flag is clear. When W_SAFE ends the hold drops at once, and for one cycle PENABLE is masked towards the core and PREADY towards the pins. A host that has been waiting in its access phase thus gives the core a proper setup phase followed by the access phase, and a write lands exactly once. For example, a write started two cycles after W_SAFE took effect completes at the second edge after W_SAFE ends.

The W_SAFE synchronizer is set by ``rst_n`` rather than cleared, and the forcing also stays on while the core's synchronized reset is low. That reset comes from the one reset synchronizer in ``mlg_top``, which feeds both the core and the wrapper. The hold therefore never ends while the core is still in reset, even when the two synchronizers resolve a late release one edge apart, and in W_SAFE no gap opens. Outside W_SAFE nothing of this shows at the pins, because the core holds all its valid and ready outputs low in reset. The same mechanism gives an APB access that was open at the core when the reset came a fresh setup phase afterwards. ``wrstn`` does not touch the synchronizer: it only returns the WIR to WS_BYPASS, and the forcing then ends through the two ``clk`` edges like any instruction change, never in the middle of a cycle.

The paths from the ``wrck`` flip-flops into the ``clk`` domain and back (WIR to the cell multiplexers, update stages to the core, core outputs to the capture) are test-mode paths: they are static while ``clk`` runs freely and are used only with ``clk`` stopped. The only crossing in functional operation is the W_SAFE select into ``mlg_sync``. The constraints can therefore treat ``wrck`` and ``clk`` as asynchronous clock groups.

Timing
------

The core clock is 96 MHz (10.42 ns). The paths that set it are the macro read (about 9.1 ns to the flip-flop at the macro), the SECDED decode of 72 bits, the projection accumulators and the APB read multiplexer. Each is given a pipeline stage of its own.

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
