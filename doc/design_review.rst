Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who saw only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second review of the plan followed (cases S1 to S5), and a third reviewed the later changes to it: the limit of frames in flight, aging across disable and enable, and the test wrapper as specified (cases V1 to V7). A fourth reviewed the rules of the slot table register and the fixes of V6 and V7 (cases W1 to W8), a fifth the plan of the binarized convolutional encoder that replaced the projections (cases E1 to E6), a sixth the plan of the lossless tile compressor (cases C1 to C8, the first of which also holds for the detector's downlink), and a seventh the plan of the downlink packet router (cases P1 to P9). One reviewer worked the router's ordinary operation, limits, errors, mode changes and budgets through that plan, and recomputed the port A write budget, the 10-cycle latency, the ring size at full rate, the macro split and the service bound in words, which all held. Every finding of the first two reviews was accepted and the specification carries the fix. For the later ones, the fix column says what was done or why nothing was. The last column names the test or run that covers the case, or says that it is still planned. Planned tests are also listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After a swap the old half takes thousands of cycles to clear. Shadow inserts waiting for it block the next tile's lookups, the encoder overruns and the latency bound fails.
     - Serious
     - No shadow inserts during the hold-off after a swap, so nothing waits. The encoder aborts and counts an overrun instead of overwriting.
     - Overrun: encoder unit test. Swaps, hold-off and deferrals against the model: ``aging`` top-level test. Aging under full-rate input on four channels: ``aging_full_rate``.
   * - R2
     - A RMW granted two cycles after a host write to the same word reads the old value and writes it back, losing the host write. A scrub write-back can likewise undo a clear.
     - Serious
     - Every granted write stays in the bank's interlock table until it lands.
     - Bank ordering model (``make model``), memory unit test replaying its cases, ``axi_insert_race`` top-level test (both orders seen), ``mlg_memory_order`` proof, ``mlg_presence_memory`` proof (insert RMWs, lookups, scrub RMWs and host writes of one word through the arbiter and bank under learning control).
   * - R3
     - A disabled channel's clear engine or queued requests land in the range that is then given to another channel.
     - Serious
     - Disable drops ungranted requests and drains granted ones. The channel stays busy and locked until its accesses and any running clear have landed.
     - Register lock tests in the host unit test. ``mlg_learn_contain`` and ``mlg_clear_contain`` formal proofs, which include disabling at any time and a partition that moves. ``handover`` top-level test (disable during the clear after a swap, range handed over, re-enable refused until the clear lands, whole SRAM compared with the model). ``mlg_top_contain`` proof on ``mlg_top`` (any disable, enable or partition move through APB or the boundary register), which found that CTRL.CLEAR on a partition past the memory or over another working channel's was accepted. Such a clear is now refused (``tb_host``, ``clear_refused``).
   * - R4
     - With swaps every frame on short frames, a swap is taken while the previous clear still runs, and a half full of stale bits becomes active.
     - Serious
     - A swap is never taken during the hold-off or while a clear runs. It is deferred and counted.
     - Learning control unit test (swaps every frame, deferrals while a clear runs), ``aging`` and ``swap_points`` top-level tests.
   * - R5
     - W_SAFE did not force the AXI channels, so the host could see a handshake that the core never saw, or the reverse, and deadlock.
     - Serious
     - W_SAFE forces every valid and ready of all AXI channels, the pixel streams and the downlink at the pins and inside, switching on one ``clk`` edge.
     - ``tb_wrapper`` (W_SAFE entered and left 60 times under random traffic on every stream), the checker's ``a_fire_both_sides``, and ``wrapper_safe`` (about 330 entries and exits under full traffic, with transfers waiting on every channel at entry and exit, everything compared with the model).
   * - R6
     - Token decisions taken when the scorer finished a frame depended on memory arbitration, so one channel's traffic could decide another's packets.
     - Serious
     - The decision is taken two cycles after the frame's last pixel, from the channel's own pixel timing.
     - Telemetry unit test (token arithmetic), ``token_exact`` and ``isolation`` top-level tests (decisions equal to the model's while channel 0 floods), ``isolation_differential`` (channels 1 to 3 identical with channel 0 idle and faulty).
   * - R7
     - Read literally, "a RMW that changes nothing writes nothing" stops every scrub write-back of a corrected word.
     - Minor
     - A RMW writes back when it corrected a bit or set a new one.
     - Memory unit test (single-bit errors found by the scrubber and by an insert are repaired), ``rmw_upset`` top-level test.
   * - R8
     - Which reader first finds a single-bit error depends on timing, so one global counter cannot match a model.
     - Minor
     - Error counters per source, and the order is declared free.
     - Memory unit test, ``ecc_flips``, ``upsets`` and ``upset_rate`` top-level tests (counters checked against the model's bounds).
   * - R9
     - The SRAM powers up random, and about 71% of random words decode as double errors.
     - Minor
     - The whole memory is cleared after every core reset before channels or the AXI window can use it.
     - Scrubber and host unit tests (init timing, AXI held off), ``init_random`` and ``init_garbage`` top-level tests.
   * - R10
     - The latency budget counted 6 cycles for the interlock, but a refused lookup waits for the channel's next slot.
     - Minor
     - Budget 12 + 12 cycles, and slot tables must keep a channel's slots at most six apart. Registering the grant later added one cycle, giving 13 + 12.
     - Memory unit test measures worst waits against the stated bound. ``throughput``, ``isolation`` and ``isolation_rate`` top-level tests check the latency register. ``mlg_arbiter_service`` proves 13 and 25 cycles for the reset table, and ``mlg_memory_service_channels`` the bound for any table whose owners' slots are at least three apart. The slot table register refuses every table that breaks the spread or the spacing (``tb_host`` directed and random cases, ``slot_table``).
   * - R11
     - Spare write halves were open to host writes, so the host could exceed its share.
     - Minor
     - The host uses only its own slots. Spare write halves go to clears.
     - Memory unit test (host grants only in host slots). ``slot_table`` (upload held to the share of one or two host slots, a table with three host slots refused). ``mlg_memory_service_host`` proves the host's own bound.
   * - R12
     - Two-port column-sum memories cost about 1.24 mm².
     - Minor
     - One single-port 512x32 per ping-pong half, holding column pairs, read and written on alternate cycles.
     - Encoder unit test at full rate with bubbles.
   * - R13
     - Entering or leaving W_SAFE in the middle of an APB access breaks the access or repeats a write.
     - Minor
     - APB forcing starts after an access completes.
     - ``tb_wrapper`` (APB with random wait states across W_SAFE entries and exits and both resets, each write counted once), ``wrapper_safe``, ``wrapper_safe_apb``, ``apb_reset_hold`` (a write held through a core reset, in and out of W_SAFE).
   * - R14
     - In WS_INTEST_RING a free-running ``clk`` samples each update many times.
     - Minor
     - One ``clk`` pulse per update in test instructions, and a core reset before functional use.
     - ``wrapper_intest`` (APB accesses through the ring, one pulse per update), ``wrapper_extest``, ``wrapper_clamp``.
   * - S1
     - A channel disabled during a clear of its shadow half stopped its engine. On re-enable the first tile either waited forever or resumed shadow inserts over a half partly uncleared, and aged-out tiles later read as seen.
     - Serious
     - A running clear always finishes. The channel stays busy and locked, and cannot be enabled, until it has landed.
     - Scrubber unit test (clear not stopped by disable), ``handover`` and ``swap_points`` top-level tests.
   * - S2
     - The three TMR copies hold the same value with the same clock and reset, so synthesis may merge them into one flip-flop, and no simulation or equivalence check would notice.
     - Serious
     - Each copy is its own preserved instance with kept registers. The synthesized netlist is checked for three flip-flops per bit.
     - ``make netlist-tmr`` on the full-size ``mlg_top`` netlist (141 TMR registers, three flip-flops per bit) and the upset case of ``make netlist-sim``, both outside CI.
   * - S3
     - An APB access started while W_SAFE holds ``apb_pready`` low can never end, because forcing was to end only while ``apb_psel`` is low.
     - Serious
     - Forcing ends at once when W_SAFE is left, and the core sees a fresh setup phase of the waiting access.
     - ``wrapper_safe_apb`` (a clear command, a read, a refused write and a write-one-to-clear, each started under W_SAFE, complete once at the second edge after the hold ends).
   * - S4
     - When all four channels swap together, one channel's clear takes about 4,000 cycles, its first tile waits, and its encoder overruns, so its results depend on its neighbours.
     - Serious
     - Shadow inserts stay off for HOLD = max(1, ceil(P / (W * H))) frames after a swap, which covers the clear at the guaranteed rate, so no tile waits for a clear.
     - Learning control unit test (hold-off length), ``aging`` top-level test with a two-frame hold-off, ``aging_full_rate`` (four channels swapping in the same frame at full rate).
   * - S5
     - A faulty camera sending frame starts every few pixels creates aborted-frame summaries far faster than any queue can hold.
     - Serious
     - A frame aborted before its first complete tile row leaves no summary, so summaries are at least 16 lines apart.
     - Ingest unit test (record only after the first tile row).
   * - V1
     - Aborted frames with a record counted as whole frames for the hold-off. A camera aborting at line 20 ends the hold-off after about 4,000 cycles, the next frame's first tile waits for a clear whose length depends on the other channels' traffic, and the channel's packets then depend on its neighbours.
     - Serious
     - Only frames that end without an abort count for the hold-off. A camera that keeps aborting keeps shadow inserts off.
     - Learning control unit test (aborted frames in the hold-off), ``aging_abort`` top-level test.
   * - V2
     - The plan stops the clear engine at disable, while the specification lets the clear finish and ends the hold-off at disable. Read with the plan, a stopped clear either never lands or leaves a half-cleared shadow.
     - Serious
     - None needed in the design. The specification already has a running clear finish after a disable (S1), with the channel busy and locked until it lands, and the RTL does so.
     - ``handover`` and ``swap_points`` top-level tests, scrubber unit test.
   * - V3
     - The count of frames in flight restarts at disable, but nothing said that the queues empty, so a stale decision could pair with a later frame. A watchdog that discarded frames in flight would leave the count stuck at four.
     - Serious
     - The specification now states what the RTL does: a disable empties the marker and decision queues, records reaching telemetry while disabled are dropped, and the watchdog only aborts the frame in ingest, so frames in flight still send their summaries.
     - Ingest unit test (limit and restart), ``disable_reenable`` and ``isolation_differential`` top-level tests. A legal slot table keeps the limit out of reach at the top level, and ``frames_in_flight`` runs the leanest legal table under full contention without a drop.
   * - V4
     - A SWAP request sampled by a frame aborted before its first tile row, or dropped at the limit, is discarded without a trace.
     - Minor
     - None yet. The rule is specified, and tests follow it. Listed in the known issues.
     - ``swap_points`` (request taken or discarded as specified).
   * - V5
     - A W_SAFE select decoded from several WIR bits can glitch into the synchronizer when the WIR changes, and a one-cycle W_SAFE drops ``pix_tready``.
     - Minor
     - The select is a flip-flop of its own, loaded at the WIR update edge.
     - ``tb_wrapper`` and ``wrapper_safe`` (behaviour at the ports unchanged). A glitch itself cannot be seen in a zero-delay simulation.
   * - V6
     - For the first two ``clk`` pulses after W_SAFE or a core reset, the W_SAFE forcing still acts on the core's inputs in WS_INTEST_RING.
     - Minor
     - The test selects of the WIR are flip-flops loaded at the update, and they turn the W_SAFE forcing and the APB hold off in WS_EXTEST, WS_INTEST_RING and W_CLAMP. The exception is gone from the specification.
     - ``tb_wrapper`` (WS_INTEST_RING with ``clk`` stopped right after W_SAFE and around a core reset, failing on the earlier RTL), the checker's ``a_no_force_in_test``, ``wrapper_intest``.
   * - V7
     - The core's reset synchronizer and the W_SAFE synchronizer resolve a release of ``rst_n`` on their own, so the APB replay can come one edge before the core leaves reset when ``rst_n`` rises close to a ``clk`` edge.
     - Minor
     - The reset synchronizer moved from ``mlg_core`` to ``mlg_top``. The core and the wrapper's W_SAFE logic take its output, so the forcing and the APB hold never end before the core leaves reset. They can still end one edge after it (W5).
     - ``tb_wrapper`` (twelve releases of ``rst_n`` with an APB access waiting, in and out of W_SAFE, with either synchronizer forced one edge late, failing on the earlier RTL), the checker's ``a_force_in_reset`` and ``a_apb_setup_after_reset``, ``wrapper_resets``.
   * - W1
     - A request that waits across a change between two legal tables can see a longer gap than either table has: the reset table followed by itself rotated by nine slots makes channel 0 wait 19 cycles, or 31 after a refusal.
     - Minor
     - The specification now takes G over the last wheel of the old table followed by the first wheel of the new one. The service proofs hold the table fixed.
     - Reviewer's memory testbench. No project test changes the table under a waiting request on purpose.
   * - W2
     - The first rule set accepted tables with a channel gap over six or with five host slots, under which the hold-off, the 64-cycle latency, the frames-in-flight bound and the host share no longer hold.
     - Minor
     - A legal table now also gives every channel a slot in any six consecutive slots and the host one or two slots.
     - ``tb_host`` (each rule broken alone, 2,000 random tables), ``slot_table``, ``frames_in_flight``.
   * - W3
     - "Table in use" was loose: reads right after a commit, a write in the last two cycles of a wheel, and the low half in use, which cannot be read.
     - Minor
     - The specification defines the current table, when the memory samples it, that unowned slots have no rule, and where its low half comes from.
     - ``tb_host`` (read-back), ``slot_table`` (read-back after every write).
   * - W4
     - The per-wheel copy of the slot table in the memory is a plain register, so an upset changes slot owners for up to one wheel without any count.
     - Minor
     - None. It changes only which requester a slot serves, for at most 32 cycles, never the order of accesses to a word. Listed in the known issues.
     - None.
   * - W5
     - When the W_SAFE synchronizer resolves a close release of ``rst_n`` one edge after the core's, an APB access that begins in the core's first cycle out of reset takes three cycles.
     - Minor
     - The specification allows it for that case.
     - ``tb_wrapper`` (releases with the W_SAFE synchronizer forced one edge late).
   * - W6
     - In a test instruction after a core reset, the ring can present an access phase with no setup phase, and nothing said what the core does.
     - Minor
     - The specification requires the controller to keep to the APB protocol there and leaves an access phase without a setup phase unspecified.
     - None needed.
   * - W7
     - With the reset synchronizer in ``mlg_top``, ``mlg_core`` used alone has no synchronized release.
     - Minor
     - The specification and the constraints say where the synchronizer sits and that ``mlg_core`` expects a synchronous release.
     - None.
   * - W8
     - ``wrstn`` in a test instruction entered from W_SAFE less than two ``clk`` edges earlier brings the forcing back until the synchronizer follows, while the text said the ports return at once.
     - Minor
     - The specification states this case.
     - None.
   * - E1
     - With W = 256 in learn mode, an upset of the pooled-map half select during a row makes conv2 read complete maps of the row before, whose signatures are already in the filter, so novel tiles score 0, and the new row overwrites the one conv2 still needs. An upset of conv2's tile counter does the same to one tile.
     - Serious
     - The half select, the tile-row count and conv2's tile counter and row bit are TMR registers. Every line-memory, pending-store and pooled-map field has a parity bit over the field, its tile column and bit 0 of its tile row, checked where it is used, and a mismatch makes the tile invalid.
     - ``encoder_tmr_upset`` (one copy of each new TMR register flipped under traffic), ``encoder_parity`` (flipped bits, a stale and a misplaced field in the line memory and the pooled maps), ``tb_enc_front``, ``mlg_enc_maps_order`` proof.
   * - E2
     - After a reset the fill writes rows 0 to 63, and a host write of row 40 early on is overwritten later without an error. A walk that found a single error in row 17 writes the corrected old row back after the host has written a new one.
     - Serious
     - The channel is weight busy during any fill and command, and weight commands and ENABLE are refused meanwhile. A host write of a row cancels a queued write-back of that row.
     - ``weight_commands`` (a weight register write in the first cycle after reset, a write of a row whose write-back is queued), ``tb_enc_weights`` (the three writers), ``mlg_enc_weight_writers`` proof.
   * - E3
     - A tile with a pooled-map parity error was to be marked invalid, but the invalid rule covered only uncorrectable lookups, so learning control would have inserted its corrupt signature.
     - Minor
     - An invalid bit travels from the encoder through the hasher, learning control ORs it into the tile's invalid flag, and the specification's invalid rule covers encoder errors.
     - ``tb_hasher``, ``tb_learn``, ``encoder_parity`` and ``weight_upsets`` (tiles invalid, not inserted, counted in the invalid bin).
   * - E4
     - With W = 16, conv2 finishes the only tile of a row 70 cycles after the row is ready, the hasher takes it 300 cycles later and the next row is ready at 256. The release 1.0 rule aborts the frame, the plan's rule does not, and nothing said which holds.
     - Minor
     - The specification states conv2's start rule, the overrun rule (the next row's last pixel at or before the start of the row's last tile) and the stall a row tolerates, 766 - F = 750 cycles.
     - ``tb_encoder`` (the tolerated stall and one cycle more, rows of 3 to 64 tiles).
   * - E5
     - The walk finds a single error and queues its write-back, and conv2 reads the row again before the write-back lands and counts it twice, so the count depends on timing.
     - Minor
     - A single error is counted when its write-back is queued, and not while that row or another is queued.
     - ``tb_enc_weights`` (a row reread by four streams before its write-back), ``weight_upsets`` (counts equal to the model).
   * - E6
     - The running sums of 64 tiles and the pending store's parity were missing from the memory budget and do not fit one 64x64 macro.
     - Minor
     - The pending pooled bits and the running sums of a tile share one 80-bit word, and the 64 words are two 64x64 macros side by side. The line memory and the pooled maps (both halves, four words per tile) are one 512x64 macro each, and the weights three 64x64 macros.
     - ``make synth`` with the new macros.
   * - C1
     - Packet A is cut after word 50 by ``rst_n``, with no tlast. A receiver framing by tlast takes A's words and all of packet B as one packet and drops both.
     - Serious
     - A new output ``tlm_tuser`` is high on every packet's first word and has its own boundary cell. The specification tells a receiver to drop an open packet when a start flag arrives, and the harness's receiver does so.
     - ``reset_mid_packet`` on both builds (``rst_n`` with the first, second, middle, last but one and last word of a packet on the bus, the next packet whole and equal to the model), ``tb_telemetry`` and the telemetry checker (start flag on every first word and only there), ``tb_wrapper`` (cell order), ``wrapper_registers``.
   * - C2
     - A smooth row coded with k = 0 (Σδ = 20, 40 bits) has bit 11 of one stored δ flipped, and the former emits a 2,050-bit sequence. The tile grows to about 155 words against its 99-word reservation, the packer overruns a queued packet in the ring, and that packet leaves with a valid error control word. A flipped option ID does the same.
     - Serious
     - The chosen option is TMR-held (at the choice and in the former), a block whose stored δ fail parity is coded with no compression, and the packer cuts a code after 99 words. Each case poisons the packet.
     - ``store_parity_cmp`` (parity errors in the block store under traffic), ``tmr_upsets_cmp`` (one copy of each option register flipped), ``tb_cmp_coder`` (parity errors, option copies flipped, and a forced overrun of the reservation with the next tile checked word for word).
   * - C3
     - With entries 2 to 5 complete, the queue's read pointer flips from 2 to 6, the queue looks empty, four packets are never sent, admission reuses their entries, and every later header goes out over another packet's code words with a valid error control word. A complete flag flipped early sends a partial packet.
     - Serious
     - The queue pointers, the open-tile count and each entry's valid flag, channel, ring start address and word count are TMR, and each packet starts at its entry's own start address.
     - ``tmr_upsets_cmp`` (one copy of each TMR register of the queue, the packetizer and the host flipped under traffic with the output held off, every packet equal to the model), ``tb_cmp_packet``.
   * - C4
     - The descriptor's fields filled all 32 bits, so the reserved-bit error could never occur.
     - Minor
     - The frame count field holds the low 12 bits of the detector's count, which leaves two reserved bits that must be zero.
     - ``malformed_cmp`` (each reserved bit set), ``tb_cmp_ingest``.
   * - C5
     - W_SAFE forced ``pkt_tready`` low, so the hold-off count kept running and test mode raised a false hold-off event.
     - Minor
     - The count stops while W_SAFE forces the handshakes.
     - ``wsafe_traffic_cmp`` (W_SAFE held past the hold-off limit), ``tb_cmp_host``.
   * - C6
     - With upsets every 10,000 cycles, two land in one of the 512 ring words after about 3 ms, so a long hold-off poisons packets that only had single upsets.
     - Minor
     - While the packetizer does not read, the read port walks the waiting words and writes corrected ones back in cycles that the packer leaves free, counting each correction once.
     - ``scrub_holdoff_cmp`` (a hold-off of several frames with upsets every 10,000 cycles, every packet sent unpoisoned, every correction counted once), ``tb_cmp_packet``.
   * - C7
     - The entry's channel had parity only. A flip sends a poisoned packet under another channel's APID and sequence count.
     - Minor
     - The channel is TMR-held with the entry's other control fields.
     - ``tmr_upsets_cmp``.
   * - C8
     - A tile whose last beat is in but whose code is still in the pipeline was both in progress and queued, so the point at which a disable cuts was ambiguous.
     - Minor
     - A tile whose last beat was accepted before the edge that clears ENABLE, or at it, is sent. Beats discarded after setting ENABLE again, before the next descriptor, are not counted as malformed.
     - ``disable_cut_cmp`` (ENABLE cleared at every cycle from a tile's last beat to its first packet word, and set again in mid-tile), ``tb_cmp_ingest``.
   * - P1
     - Input 0 accepts the last word of packet P, bound for output 1, at cycle 0, and output 1 is disabled at cycle 1. The sweep runs at once, but P's entry is written only at cycle 3, so its done bit for output 1 is never set. P stays at the head of the queue, and 16 packets later ``rin_tready[0]`` stays low for good, which also cuts input 0's traffic to output 0. A hold-off flush left the same hole for every multicast packet that ended after it.
     - Serious
     - An output is closed while it is disabled or flushing, and closed is a level. Every entry written while the output is closed gets its done bit at once, and the entries already valid are swept. A flushing output stays closed until its presented word is accepted.
     - ``disable_offsets`` (output 1 disabled at every offset from -4 to +4 cycles around a packet's last word), ``holdoff_flush`` (output 1 stuck for 20,000 cycles under multicast traffic, every waiting packet released, no input stall, output 0 within 5% of its rate), ``flush_release`` and ``flush_beside`` (room given back within the flush bound), the router ordering models (``make model``) and their counterexamples replayed by ``ordering_cases``, ``mlg_rtr_queue_bound`` proof (release and close-sweep bounds), ``tb_rtr_example``.
   * - P2
     - With 15 entries valid, a 2-word packet A is admitted at cycle 0 and ends at cycle 1. B's first word at cycle 2 still sees a free entry, because A's entry is written only at cycle 4. B then ends with no entry, and is lost, overwrites the head or stalls its input inside a packet.
     - Serious
     - A packet reserves its queue entry at its first word, together with its ring words, and a drop gives both back.
     - ``full_queue`` (this sequence, B sees ``rin_tready`` low), the queue checker's ``a_places`` (valid and reserved entries never exceed 16), ``mlg_rtr_queue_bound`` proof, and the pipeline model's counterexample for this rule replayed by ``ordering_cases``.
   * - P3
     - Entry 3 sends APID 0x123 from input 0 only, and input 2's default route is output 1. A failing input 2 sends APID 0x123. No entry permits it, so it falls through to the default route and reaches the recorder under the detector's APID.
     - Serious
     - When the lowest matching valid entry does not permit the input, the packet is dropped and counted as UNPERMITTED. The default route serves only APIDs that no valid entry matches.
     - ``routing`` (this case), ``traffic``, ``tb_rtr_input``, and the system test's entry 4.
   * - P4
     - The last ring read of an odd-length packet brings one word, so back-to-back 5-word packets take 6 cycles each, one more than the budget.
     - Minor
     - The budget is L + (L mod 2) cycles per packet, and the service bound in cycles counts the idle cycle.
     - ``back_to_back`` (packets of 4 to 40 words, odd and even, each within its figure), ``fairness`` (waits against the service bound in cycles).
   * - P5
     - In the small build a 64-word ring holds 128 packet words, so a packet of MAX_WORDS = 256 is never admitted and ``rin_tready`` stays low. The PDK also has no 64x8 two-port macro.
     - Minor
     - The legal ring depths are 256 and 512 ring words, built from 256x32 and 256x8 or 512x32 and 512x8 macros. MAX_WORDS is capped at 256 and at half the ring, resets to the cap, and a larger write is refused.
     - ``refusals`` (writes above the cap refused), ``tb_rtr_host``, ``full_ring`` on both builds.
   * - P6
     - With QUANTUM = MAX_WORDS = 64, a disabled input's MAX_WORDS written to 256 was accepted. A turn could then send no packet, which breaks the service bound.
     - Minor
     - MAX_WORDS can be written only while its input is disabled and its queue empty, and never above any of the input's quanta.
     - ``refusals`` (this sequence refused with PSLVERR), ``tb_rtr_host``.
   * - P7
     - Output 0 finds a single error in word X at cycle t, and the write-back lands at t + 3, when output 1, behind on the same multicast packet, reads X. The macro's read result is undefined, and the error may be counted twice.
     - Minor
     - No write-back goes to the address that port B reads in the same cycle, and every read is compared with the pending and just landed write-back addresses.
     - ``multicast_upset`` (output 1 from 0 to 4 cycles behind, counted once), ``writeback_queue``, the walk checker's ``a_write_back_not_read``.
   * - P8
     - A double error in a waiting packet is never written back, so every pass of the walk counted it again during a long hold-off.
     - Minor
     - Each entry has a poisoned flag, set by the first reader or walk that finds the error, and UNCORRECTABLE advances only when the flag is set.
     - ``poison_holdoff`` (one double error through a hold of 10,000 cycles, counted once), ``ring_upsets``.
   * - P9
     - The output register can hold one word for the whole hold-off, and an upset there changes a presented word, which breaks AXI4-Stream and sends a wrong word without poison. An upset in a buffer pointer drops or repeats a word.
     - Minor
     - The output register is TMR with the vote at the port, the buffer keeps the ring's check bits, and its pointers are TMR.
     - ``tmr_held_output`` (every TMR copy flipped in turn while an output holds a word, the port unchanged and each fix counted), ``tmr_upsets``, ``mlg_rtr_output_hold`` proof.
