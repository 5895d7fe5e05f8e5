Known issues
============

This is the one list of what does not work yet, what was not run, and the targets that are not met or not yet measured. Tests that fail today are also listed in ``dv/tests/known_failures.txt`` with the same reason, so that they run in ``make test`` without failing it.

Layout and sign-off
-------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Status
   * - Layout
     - ``mlg_top`` is laid out whole in both builds, ``mlg_cmp_top`` whole in its own and ``mlg_rtr_top`` whole in both of its builds. All five builds meet the layout criteria of ``make pnr`` at 1000/96 ns, and their routed netlists are proved equal to the RTL. Not run: DRC with the IHP KLayout deck, LVS, and a check that every SRAM supply pin reaches the power grid. The equivalence proof of the routed netlist treats registers as free and does not check the crossings between ``wrck`` and ``clk``, so it says nothing about the TMR copies or the synchronizers.
   * - Timing margin
     - Synthesis of the detector's default build leaves +0.021 ns on its layout estimate, on a token bucket path of 52 levels, and the netlist before repair is 3.500 ns short. The small build leaves +0.047 ns. An earlier trial at 10.42 ns with 0.3 ns of extra clock uncertainty met with +0.044 ns, so every path of the default build then had at least 0.344 ns on the synthesis estimate. That trial was not repeated at 1000/96 ns. The default build's layout leaves +0.402 ns of setup slack at the slow corner, and its fast-corner hold slack of +0.052 ns is below the 0.2 ns margin that hold repair aims at, as is the small build's +0.104 ns. The compressor, measured at 1000/96 ns, leaves +0.097 ns on its synthesis estimate, on a path of 27 levels into the former (-0.219 ns before repair). Synthesis trades slack for area there and does not reach +0.3 ns. A trial with 0.3 ns of extra clock uncertainty met with +0.104 ns, again on a path into the former, so in that trial every path of the compressor had at least 0.404 ns at the real clock on the synthesis estimate. Its layout leaves +2.758 ns of setup slack at the slow corner, and its fast-corner hold slack of +0.149 ns is below the 0.2 ns margin that hold repair aims at.
   * - Router sign-off
     - Both router builds are laid out whole and meet the layout criteria of ``make pnr``, with the routed netlists proved equal to the RTL. Synthesis leaves +0.433 ns on the layout estimate in the default build, on a path from the reset synchronizer into a scheduler's choice register, and +1.504 ns in the small build. Fast-corner hold slack ends at +0.051 ns in the default build's layout and +0.072 ns in the small build's, below the 0.2 ns margin that hold repair aims at. As for the other blocks, DRC with the IHP KLayout deck and LVS are not run.

Checks not run or not complete
------------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - Service bounds
     - Proved at bank 0 with the small bank depth and four channels, for any slot table whose owners' slots are at least three apart, which every legal table meets. The table is held constant in the proofs, so a wait across a change of the table (review case W1) is not proved. The scrubber's 4G + 1 bound after a refusal is proved but not reached by the cover run, and the host proof assumes that the scrubber reads the host's word at most once from six cycles before the wait.
   * - Presence with the real memory
     - Proved in one job for one channel in one band of the small build (``mlg_presence_memory``), with a second channel, the scrubber and the host as free requesters of bank 0, a slot table that may change every cycle, no upsets, one reset, the watched word starting cleared and the SRAM arrays of banks 1 to 7 removed. Every band, upsets and uncorrectable words are proved only in two parts (``mlg_memory_order`` and ``mlg_learn_presence``). The second channel is free requests outside the partition, not a second learning control. The host may write the watched word, and the cover run reaches such a write while the chosen insert lives, but not a lookup after it, because the host has no slot before the second wheel after reset, and reaching that lookup as well made the cover run about half as long again. ``mlg_learn_presence`` reaches both a lookup of a word that the host replaced and one of a word that a later insert set again.
   * - Containment with the wrapper in place
     - Proved on ``mlg_top`` for two channels at the small bank depth (``mlg_top_contain``), with the units that the property does not depend on cut free and APB at the core assumed to keep to its protocol. The default build is not proved.
   * - Fault-free TMR in the proofs
     - Every proof assumes that the TMR registers hold their value.
   * - Compressor ring order
     - ``mlg_cmp_ring_order`` is proved unbounded by k-induction (k = 2) at rings of 4 and 8 words with a tile limit of 2 words, so the overwrite check and the order of the code words hold over any number of laps of the ring, and its cover run sends a word of the third lap at the ring of 4 words. The specified ring of 512 words and tile limit of 99 words are not proved. The ring array is cut: reads of the watched address return its word with its check bits, and every other read returns free data, so ring upsets are not proved. The proof assumes one reset, admissions only in the cycle after a cycle with room, words and ends only of admitted tiles, and at most 2 words per tile, and it merges the three copies of each TMR register into one. That every queued word is eventually sent is not proved, only that it leaves correctly when its packet is sent. The lemmas that make the properties inductive about the design alone (queue entries, reservation, room flags and read pointer) are also concurrent assertions in the packet unit's checker, while those about the watched word exist only in the proof.
   * - Compressor packer and first word
     - ``mlg_cmp_packer_bits`` assumes one reset, pieces of 1 to 64 bits and at most 3168 code bits per tile, so the cut of a longer tile is proved only in simulation. ``mlg_cmp_first_word`` proves the packet unit's share of the first-word bound, 6 cycles from the packer's good end, with the ring array cut and one reset assumed. The whole 40-cycle bound from the tile's last beat on ``mlg_cmp_core`` is not proved.
   * - Router ring order
     - ``mlg_rtr_ring_order`` is bounded to 18 cycles with one input and one output at a ring of 4 ring words (``RTR_RING_ADDR_W`` of 2), MAX_WORDS of 2 to 4 and an empty route table. The queue leaves reset empty with its ring pointers and indices at any place, so the bound covers packets that run past the end of the ring in either lap of the pointers' wrap bit, and its reach run sends such a packet. Two whole laps of the ring from one start are not covered and no unbounded proof exists. The job takes 93 s at a machine load near 10 and took up to 356 s near 25 (``make build/formal/mlg_rtr_ring_order.result``). A bound of 20 cycles was still at step 19 after nearly nine minutes on the loaded machine. An unbounded attempt on the ownership of ring words alone (ingest and queue with free outputs, k-induction with lemmas on the ring pointers, the entries, the room limits and the ingest's framing) was stopped with the solver still working on the induction step, so it is not in the job. The ring array is cut, the SECDED units are stand-ins that find no error and the walk is reduced to its port arbitration, so ring errors and write-backs are not proved. Two outputs, multicast, closing and flushing are not in this proof. In simulation ``mlg_rtr_order_props_chk`` checks the order of packets and words at every output on both builds, including closing and flushing.
   * - Router service bound
     - ``mlg_rtr_service`` is bounded to 36 cycles for two inputs and one output, with MAX_WORDS of 2 to 3, quanta of MAX_WORDS to 4, the ingests cut to free packet ends and the output always open and ready. Waits that start late in the bound are checked only in part. The bound checked is the specified B. The reach run shows a wait of 12 cycles against B = 31 at the largest settings, so how close the design comes to B is not known. Ring reads return zero and the SECDED units are stand-ins that find no error, because no timing depends on the data. The job takes 290 s at a machine load near 10 and took up to 567 s near 25 (``make build/formal/mlg_rtr_service.result``), which leaves less margin to its time limit of 900 s than the other router jobs. No unbounded proof was attempted. The simulation checker starts the wait at the first take of another input, a few cycles after the turn end that the specification counts from.
   * - Router queue
     - ``mlg_rtr_queue_bound`` proves the places bound unbounded with the real ingest, and the release and close-sweep bounds unbounded with the ingest cut to free packet ends that keep the places bound. Done marks of an output are assumed only for entries it has taken, and MAX_WORDS changes only while the input is disabled and empty.
   * - Router TMR in the proofs
     - Every router proof except ``mlg_rtr_output_hold`` replaces the TMR registers by one copy each, which is their behaviour without upsets. ``mlg_rtr_output_hold`` keeps the real output register with its copies free of upsets.
   * - Coverage figures
     - Verilator counts statement blocks and branches, not every line, so continuous assignments are not measured and the coverage figure flatters the datapath. ``mlg_top`` and ``mlg_wrapper`` hold only continuous assignments and instances, so no point is counted in them, and the same holds for ``mlg_rtr_core``, ``mlg_rtr_top`` and ``mlg_rtr_wrapper``. The router is written mostly in continuous assignments: the queue's send pointers, close sweep and release, the scheduler's turn and choice, and the output's descriptor queue and flush are not measured, so ``mlg_rtr_queue`` has only 13 line and 10 branch points. Every router point is reached, which says that those blocks run, not that every condition in them was seen.
   * - Long runs under coverage
     - With three jobs on a machine shared with other work, ``scrub_pass_time_default`` and ``sequence_wrap_small`` ran past the 900 s limit of a coverage run and failed ``make coverage``, and ``fairness_rtr`` took 249 s there and 682 s in a run beside it. They stay within the limit on eight free cores (see CI run time), so the limit holds only on a machine that is not overloaded. ``upset_rate_default`` must run two scrub passes at the reset interval, 2,118,786 cycles, and is the longest harness test. Run on its own on a machine shared with other work (load up to 8 on eight cores), it took 505 s and 542 s on the coverage build and 270 s and 305 s on the plain build, so it is the first test to pass the limit on an overloaded machine.
   * - Netlist simulation scope
     - ``make netlist-sim`` runs one test on the synthesized ``mlg_top``, one on the synthesized ``mlg_cmp_top`` and one on the synthesized ``mlg_rtr_top`` of either router build, without timing and with the wrapper in WS_BYPASS. The compressor's test sends only well-formed tiles, apart from one on a masked channel, and injects no ring or block store upset. No wrapper instruction, W_SAFE or reset under traffic runs on the netlist.
   * - Frames-in-flight limit at the top level
     - A legal slot table keeps the limit out of reach, so only the ingest unit test reaches it. ``frames_in_flight`` runs the leanest legal table under full contention and sees no drop. The reference model follows a drop only when a test names the frame, which only its self-test does.
   * - Slot table changes
     - ``slot_table_change`` pins the wheel at which a new table takes effect by fitting the wheel's phase and two fixed delays to what the ports show, so a window of one to four cycles before the end of a wheel fits as well as the specified two. It measures the wait across a change for host writes only, because a channel request's wait is not visible at the ports.
   * - CTRL.CLEAR refusals
     - ``clear_refused`` runs on one seed. A channel made busy by the clear after a swap, and the cycles right after a disable, in which an overlap refusal may go either way, are checked only in the host unit test and the model's self-test. In the default build every aligned partition ends inside the memory, so an aligned partition past the memory is tested only at the small depth.
   * - Lock timing at the top level
     - ``lock_timing`` checks on both builds a lock that ends between a write's setup and access phases (WEIGHT_BUSY after a WRITE command, at every delay). A lock that begins there cannot be made from the ports, because every lock rises at the edge that ends the write that causes it, so that direction is tested only in ``tb_host`` and ``tb_host_one``. The test relies on a WRITE command keeping WEIGHT_BUSY for the same number of cycles every time, which the weight memory does because a command drops every read in flight.
   * - Host unit test builds
     - ``tb_host`` runs in ``make test`` with four channels and, as ``tb_host_one``, with one. Two and three channels are not run.
   * - Encoder proofs
     - ``mlg_enc_maps_order`` replaces the front end's datapath by free map writes that keep its contract (each word written within 16 cycles of the pixel that completes it), removes the SRAM arrays and ties off the host's weight commands, for frames of one to three tiles. ``mlg_enc_weight_writers`` replaces the weight decoder by its specified outcome on the watched row and compares data bits only. The front end's side of the contract is checked in simulation only, by ``dv/assert/mlg_enc_props_chk.sv``.
   * - Encoder parity tests
     - ``encoder_parity`` damages pooled-map words only after the row is ready, and line-memory and pending-store fields only in tile columns 0 to 3, after the tile's last access in that line.
   * - Encoder overrun at the top level
     - An encoder overrun needs a downstream stall of 750 cycles, which no legal slot table allows, so only ``tb_encoder`` reaches it.
   * - Telemetry hold-off at the largest frame
     - ``telemetry_holdoff`` runs at the smallest frame and at 1024 x 16, not at 1024 x 1024, which would take a million cycles per frame.
   * - Compressor queue entry parity at the top level
     - A parity error in the fields of a queue entry that are not TMR (descriptor, code length, raw CRC, poison flag) is injected only in ``tb_cmp_packet``. The top-level upset tests flip ring words, block store values and TMR copies.
   * - Compressor code cut at 99 words
     - Only a fault inside the coder can make a code longer than 99 words, so the cut is tested in ``tb_cmp_coder`` with the packer driven directly, and proved in ``mlg_cmp_packer_bits`` only up to 3,168 bits.
   * - Compressor wrapper capture
     - ``wrapper_instructions_cmp`` checks what the output cells capture in WS_EXTEST and WS_INTEST_RING only for an APB read of ID. ``tb_cmp_wrapper`` checks the cell order and every instruction around a stand-in core.

Weaknesses found by review and tests
------------------------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
   * - Scrubber and host wait behind channel accesses
     - When a channel accesses the same word just before them, the scrubber and the host wait for it and for the channel's hold. The memory testbench has seen 46 and 87 cycles against their own-slot bounds of 21 and 41. The specification states this.
   * - SWAP discarded with a frame (review case V4)
     - A SWAP request sampled by a frame that is aborted before its first tile row, or dropped at the limit of frames in flight, is discarded without any count, as specified.
   * - APB after a close reset release (review case W5)
     - When ``rst_n`` rises too close to a ``clk`` edge and the W_SAFE synchronizer resolves it one edge after the core's, an APB access that begins in the core's first cycle out of reset completes at edge 5 instead of edge 4. The specification allows it.
   * - Slot table copy in the memory (review case W4)
     - The memory's per-wheel copy of the slot table is a plain register. An upset changes which requester a slot serves for at most one wheel, without a count. It never changes the order of accesses to a word.
   * - Wait across a slot table change (review case W1)
     - A request that waits across a change of the table can wait longer than either table's bound, 19 and 31 cycles instead of 13 and 25 in the reviewer's case. The specification states the bound for this case.
   * - Test-mode selects
     - The selects of WS_EXTEST, WS_INTEST_RING and W_CLAMP act from flip-flops loaded at the WIR update, without a synchronizer, so the controller must stop ``clk`` while it changes the WIR or the WBR in those instructions, and leaving them switches the ports at once. W_SAFE needs ``clk`` running and takes effect two or three ``clk`` edges after the WIR update.
   * - Reset conv1 thresholds
     - With T1 = 0 every zero-mean filter fires on about half of the windows, so the OR pool leaves about 94% ones in the pooled map of a noisy tile, and noise tiles differ in only about 11 of 64 signature bits. Software should program CONV1_THRESH for the scene. The tests that need novel noise tiles program thresholds or use textured tiles.
   * - Conv2 time per tile
     - A tile's result is ready 73 cycles after its start, and every map read that waits behind a front-end write adds one, against a limit of 80. The checker asserts the limit, and no test has come near it.
   * - Compressor former's working copy
     - The former checks a block's parity when it copies the block store half, and then codes from its own copy of 16 values, which carries no parity, so an upset in the copy during the block's seven cycles gives a wrong code in a packet that is not poisoned. An even number of flips in one stored value is not seen by its parity either. In both cases the code keeps the chosen option's length limit, and the raw-pixel CRC in the header lets the ground find the tile wrong.
   * - Compressor sequence count read
     - SEQ_COUNTc shows a packet's sequence count up to four cycles after the packet's first word is presented, as the specification allows for counters.
   * - CI run time
     - ``bash .ci/run`` runs ``make check-tools`` and then ``make lint elab formal mutants coverage test``, whose goals share one schedule on all cores, with every harness test run once on the instrumented build for both ``make test`` and ``make coverage``. The tests of each harness build start as soon as that build is done, and every lane starts the jobs of ``CHECK_LONGEST`` first, so the run is bound by the total CPU time of its jobs and not by one chain. A clean run in a fresh clone on eight cores, of this state apart from documents, took 1,773 s, so the run is at the half hour and can pass it on a busier machine. The test ``upset_rate_default``, which runs two scrub passes of the default build, is among the longest jobs and starts first. Near their end both runs waited on the instrumented build of ``tb_cmp_coder``, whose generated model is one file of about 105 MB that compiles alone for about ten minutes, and on the instrumented unit tests of the host. Timed one by one on a shared machine, the longest proofs are ``mlg_rtr_queue_bound``, ``mlg_rtr_ring_order``, ``mlg_rtr_service``, ``mlg_enc_maps_order``, ``mlg_memory_service_channels`` and ``mlg_top_contain``, and the longest harness tests ``scrub_pass_time_default`` and ``sequence_wrap_small``.
   * - Long top-level test
     - ``sequence_wrap_small`` runs 4,207,988 cycles to reach the wrap of the 14-bit sequence count, which is close to the least that the specification allows, because it already sends the smallest frame at one pixel per cycle with no idle time between frames and a token bucket that drops nothing, and the small build has one channel. The test holds ``wrck`` low while the wrapper idles in WS_BYPASS, which saves about a quarter of the evaluations of the design per cycle. It took 350 CPU seconds on the instrumented small build, against 392 s without the hold, with both runs side by side on the same shared machine. That is well under the 900 s limit of a harness run on a free machine, but a machine loaded more than twice over can still stop it.
   * - Disable at a watchdog fire
     - The specification does not say what happens when CTRL.ENABLE is cleared in the cycle in which the watchdog count reaches WATCHDOG or in the firing cycle. Reading the RTL, ERR_PIPE.WATCHDOG then still counts and the frame is dropped by the disable without a watchdog record. No test or model covers this case.
   * - Router header checks
     - The header fields of words 0 and 1 (version, APID and length) are checked from the ingest's word register in the cycle after the word is accepted, and that register is neither TMR nor corrected. An upset of such a field in that one cycle can drop the packet or send it to the wrong output. The words themselves get their check bits before that register, so an upset there reaches the ring as a correctable single error.
   * - Small router build at exactly its quantum share
     - ``flood_share_rtr_small`` fails, and it is listed in ``dv/tests/known_failures.txt``. Beside a flood on input 0, input 1 offers exactly its quantum share (half of the output) in random even lengths of 4 to 128 words, and it is stalled for 22,442 cycles on seed 1, although no packet waits past the service bound. With fixed 64-word packets it is not stalled, and the default build passes the same test. The limit is the ring, not the scheduler. At the reset MAX_WORDS an input of the small build can hold only 256 packet words waiting (section "Admission, ring and queue" of the interface specification), while a source at half the output that waits up to the service bound for its turn can build a larger backlog. Lowering MAX_WORDS to the source's longest packet raises the limit.
