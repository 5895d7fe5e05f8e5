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
     - ``mlg_top`` is laid out whole in both builds and meets the layout criteria of ``make pnr``. Not run: DRC with the IHP KLayout deck, LVS, and a check that every SRAM supply pin reaches the power grid. The equivalence proof of the routed netlist treats registers as free and does not check the crossings between ``wrck`` and ``clk``, so it says nothing about the TMR copies or the synchronizers.
   * - Timing margin
     - The default build meets 96 MHz at the slow corner with +0.17 ns of setup slack after layout. Fast-corner hold slack ends at +0.08 ns, below the 0.2 ns margin that hold repair aims at, with about 32,000 delay cells added.
   * - Release
     - Not made. The proofs listed as not complete below stand between the block and a release.

Checks not run or not complete
------------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - Service bound for any slot table
     - A table that gives one owner two adjacent slots breaks the bound, because one interlock entry refuses the owner at both. The specification asks for slots at least three apart, and with that condition the channel bound is proved for any table (``mlg_memory_service_channels``), but that job has no cover task yet. The slot table register does not refuse a table that breaks the condition.
   * - Scrubber and host service bounds
     - Not proved. In the held-out job ``mlg_memory_service`` the base case passes to depth 20 for any spaced table, but the induction step fails from unreachable states, because the helper invariants for a host write refused twice are too weak, and PDR did not finish. The scrubber proof with the reset table was not attempted. Only the simulation forms run, in the memory unit test. The channel bound's simulation form in the memory checker has no spacing condition, which the reset table meets.
   * - Presence with the real memory
     - Proved in two parts (the memory keeps grant order with every requester, and learning control keeps every live signature against such a memory), for one channel and bank 0, without upsets. No single proof has the arbiter and bank in place under learning control.
   * - Containment with the wrapper in place
     - Not proved. The containment proofs run on learning control and the clear engines, not on ``mlg_top``.
   * - Fault-free TMR in the proofs
     - Every proof assumes that the TMR registers hold their value.
   * - Coverage figures
     - Verilator counts statement blocks and branches, not every line, so continuous assignments are not measured and the coverage figure flatters the datapath. ``mlg_top`` and ``mlg_wrapper`` hold only continuous assignments and instances, so no point is counted in them.
   * - Netlist simulation
     - ``make netlist-sim`` runs one test on the synthesized ``mlg_top`` without timing, with the wrapper in WS_BYPASS. No wrapper instruction, W_SAFE or reset under traffic runs on the netlist.
   * - Frames-in-flight limit at the top level
     - Ingest drops a frame when four frames of its channel are in flight, which needs a slot table that starves the channel. Only the ingest unit test reaches the limit, and the reference model does not implement it.
   * - Telemetry hold-off at the largest frame
     - ``telemetry_holdoff`` runs at the smallest frame and at 1024 x 16, not at 1024 x 1024, which would take a million cycles per frame.
   * - APB access open when the core is reset under W_SAFE
     - Not tested, because the harness abandons an APB access at a core reset.

Weaknesses found by review and tests
------------------------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
   * - Scrubber and host wait behind channel accesses
     - When a channel accesses the same word just before them, the scrubber and the host wait for it and for the channel's hold. The memory testbench has seen 46 and 87 cycles against their own-slot bounds of 21 and 41. The specification states this.
   * - Hold-off assumes the default slot supply
     - The hold-off after a swap is computed from the guaranteed clear rate of the reset slot table. A table that gives a channel fewer slots can make its first tile after the hold-off wait for the clear.
   * - SWAP discarded with a frame (review case V4)
     - A SWAP request sampled by a frame that is aborted before its first tile row, or dropped at the limit of frames in flight, is discarded without any count, as specified.
   * - W_SAFE forcing in the test instructions (review case V6)
     - For the first two ``clk`` pulses after W_SAFE or a core reset, the W_SAFE forcing still acts on the core's inputs in WS_INTEST_RING. The specification states this exception.
   * - APB replay against the core's reset release (review case V7)
     - The W_SAFE synchronizer and the core's reset synchronizer resolve a release of ``rst_n`` on their own. When ``rst_n`` rises close to a ``clk`` edge, the replayed setup phase can reach the core one edge before it leaves reset. Ending the hold from the core's synchronized reset would remove this.
   * - Test-mode selects
     - The selects of WS_EXTEST, WS_INTEST_RING and W_CLAMP act straight from the WIR, so the controller must stop ``clk`` while it changes the WIR or the WBR in those instructions, and leaving them switches the ports at once. W_SAFE needs ``clk`` running and takes effect two or three ``clk`` edges after the WIR update.
   * - Long top-level test
     - ``sequence_wrap_small`` runs 4.2 million cycles, about 150 s, to reach the wrap of the 14-bit sequence count.
