Malegaon-AD interface specification
===================================

Malegaon-AD cuts each frame of up to four pixel streams into 16x16 tiles, reduces every tile to a 64-bit signature and a brightness code, and looks the signature up in its channel's Bloom filter. The filters of all channels share one SECDED-protected memory of eight banks. Each tile gets a novelty score, channels in learn mode insert what they see, and once per frame each channel sends a CCSDS Space Packet that summarizes how novel the frame was.

This document specifies what can be seen at the ports and registers, exactly enough to build a reference model from it. Where two requests can meet on one address or resource, it gives the outcome or says that the order is free. The internal structure is described in the design description.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 1 to 4
     - 4
     - Pixel channels
   * - ``BANK_DEPTH``
     - 1024 or 4096
     - 4096
     - Words per bank, giving 512 kbit or 2 Mbit in eight banks

Two builds are shipped: the default build (four channels, 2 Mbit) and the small build (one channel, 512 kbit). Bands, bits per band, frame size and partitions are run-time settings.

Ports
-----

``mlg_core`` holds every functional unit. ``mlg_top`` is ``mlg_core`` inside the P1500 test wrapper and adds the wrapper pins. All functional ports are synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion, release synchronized in ``mlg_top``
   * - ``pix_tdata``
     - in
     - 16N
     - Pixel of channel c in bits 16c+11:16c, bits 16c+15:16c+12 ignored
   * - ``pix_tuser``
     - in
     - 2N
     - Bit 2c start of frame (SOF), bit 2c+1 end of line (EOL)
   * - ``pix_tlast``
     - in
     - N
     - End of frame (EOF)
   * - ``pix_tvalid``
     - in
     - N
     - Pixel valid
   * - ``pix_tready``
     - out
     - N
     - High whenever the core is out of reset
   * - ``tlm_tdata``
     - out
     - 32
     - Downlink data, four packet bytes, the first in bits 31:24
   * - ``tlm_tlast``
     - out
     - 1
     - Last word of a packet
   * - ``tlm_tuser``
     - out
     - 1
     - First word of a packet (see Downlink framing)
   * - ``tlm_tvalid``
     - out
     - 1
     - Downlink valid
   * - ``tlm_tready``
     - in
     - 1
     - Downlink ready
   * - ``apb_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Ignored, every write writes the whole register
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pready``
     - out
     - 1
     - High in the first access-phase cycle, low in reset
   * - ``apb_pslverr``
     - out
     - 1
     - Refused write (see Registers)
   * - ``axi_aw*``
     - in/out
     -
     - ``awid`` 4, ``awaddr`` 18, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awvalid``, ``awready``
   * - ``axi_w*``
     - in/out
     -
     - ``wdata`` 64, ``wstrb`` 8, ``wlast``, ``wvalid``, ``wready``
   * - ``axi_b*``
     - in/out
     -
     - ``bid`` 4, ``bresp`` 2, ``bvalid``, ``bready``
   * - ``axi_ar*``
     - in/out
     -
     - ``arid`` 4, ``araddr`` 18, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arvalid``, ``arready``
   * - ``axi_r*``
     - in/out
     -
     - ``rid`` 4, ``rdata`` 64, ``rresp`` 2, ``rlast``, ``rvalid``, ``rready``
   * - ``irq_error``
     - out
     - 1
     - Level, active high
   * - ``irq_event``
     - out
     - 1
     - Level, active high

``mlg_top`` adds the wrapper pins ``wrck``, ``wrstn``, ``wsi``, ``wso``, ``selectwir``, ``capturewr``, ``shiftwr`` and ``updatewr`` (see Test wrapper).

Clocks and resets
-----------------

``clk`` runs the whole core. The wrapper runs on ``wrck``. ``rst_n`` resets the whole core and leaves the wrapper alone. ``wrstn`` resets the wrapper and leaves the core running. How each reset alone meets the wrapper's instructions, W_SAFE among them, is given under Wrapper reset in the Test wrapper section.

While the core is in reset, every valid and ready output of the core is low (``pix_tready``, ``tlm_tvalid``, ``apb_pready``, and every AXI valid and ready), so no port accepts a transfer, and both interrupts are low. The release of ``rst_n`` is synchronized with two flip-flops, so the core leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises. This synchronizer sits in ``mlg_top`` and also releases the wrapper's W_SAFE forcing and APB hold (see Wrapper reset), so ``mlg_core`` used on its own expects a reset whose release is already synchronous to ``clk``. After that the ports behave as follows.

* ``pix_tready`` goes high one cycle later and stays high.
* APB accesses work at once. Counting the rising edges of ``clk`` after ``rst_n`` rises, the core leaves reset at edge 2, and the first access completes at edge 4 at the earliest, whether it began before or after edge 2. An access that began earlier is held with ``apb_pready`` low until then.
* The memory is cleared (see Initial clear). ``axi_awready`` and ``axi_arready`` stay low and CTRL.ENABLE cannot be set until STATUS.INIT_DONE is high.

Disabling a channel (CTRL.ENABLE cleared, or by its watchdog, which only aborts the frame) resets only that channel's pipeline and never an access that a bank has already granted.

Pixel input
-----------

Each channel takes one pixel per cycle at most. ``pix_tready`` is never low outside reset, including while the channel is disabled or drops a malformed frame. A disabled channel accepts and discards its pixels, and a frame in progress when the channel is disabled is dropped with no count, record or packet.

A frame is W = 16 * FRAME_SIZE.WIDTH pixels wide and H = 16 * FRAME_SIZE.HEIGHT lines high. Its first pixel carries SOF, the last pixel of each line carries EOL, and its last pixel carries EOL and EOF. Ingest tracks the column x and line y of the next pixel.

Frame errors
~~~~~~~~~~~~

Ingest is idle, in a frame, or dropping. The edge that sets CTRL.ENABLE leaves ingest idle. In idle, a pixel with SOF starts a frame. A pixel without SOF is a MISSING_SOF error and ingest starts dropping. While dropping, pixels without SOF are discarded without a count, and a pixel with SOF starts a frame.

Inside a frame every pixel is checked. The first matching row of this table decides. A pixel with SOF inside a frame aborts that frame and is then checked again as the first pixel of a new frame, so it can count a second error (for example SOF_IN_FRAME followed by SHORT_LINE for a one-pixel line).

.. list-table::
   :header-rows: 1

   * - Error
     - Condition on the pixel at (x, y)
     - Then
   * - SOF_IN_FRAME
     - SOF set
     - Abort the frame, and this pixel starts a new one at (0, 0)
   * - SHORT_LINE
     - EOL set and x < W - 1
     - Abort, drop
   * - LONG_LINE
     - EOL clear and x = W - 1
     - Abort, drop
   * - EARLY_EOF
     - EOF set, and not x = W - 1 and y = H - 1
     - Abort, drop
   * - LATE_EOF
     - EOF clear, x = W - 1 and y = H - 1
     - Abort, drop

A first pixel with SOF is checked by the same table, so a frame can fail on its first pixel. A pixel that matches no row is passed on. The pixel at (W - 1, H - 1) with EOL and EOF ends the frame, and ingest returns to idle. Every error increments its own counter (ERR_LINE, ERR_FRAME, ERR_EOF) and sets the MALFORMED cause. The pixel that causes an abort is not used.

A frame has a record once its first tile row is complete, that is once pixel (W - 1, 15) has been accepted. A frame aborted before then leaves no trace beyond its error count: no tiles, no record, no token decision and no packet. An aborted frame with a record keeps the tiles of its complete tile rows, its partial tile row is discarded, and it still sends a summary with the aborted flag set. This keeps summaries at least 16 lines apart, so a camera that sends frame starts far too often cannot produce more summaries than the pipeline can queue. A frame can also be dropped at pixel (W - 1, 15) instead of getting its record, when four earlier frames of the channel are still in flight (see Frames in flight).

When the watchdog fires in the same cycle in which a pixel arrives, the watchdog abort comes first and the pixel is handled as if ingest were dropping: a pixel with SOF starts a new frame without a SOF_IN_FRAME error, and any other pixel is discarded.

Dead pixels and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The 16 DEAD registers of a channel form its dead-pixel table. An entry with VALID set matches the pixel at (x, y) when x = COLUMN and either WHOLE is set or y = ROW. A matching pixel takes the output value of its left neighbour, which may itself have been replaced, or PIXEL.FILL in column 0. For example, with entries for columns 0 and 1 of a line, both pixels take the fill value.

A pixel is saturated when its raw value is at least PIXEL.SAT_LEVEL and it is not dead. A dead pixel is never saturated.

Tile features
-------------

Tiles are numbered by tile column u = x / 16 and tile row v = y / 16. Each channel reduces every tile to its 64-bit signature with a small binarized convolutional network of fixed shape and programmable weights, and forms a brightness code and a saturated count beside it. Only the tile's own pixels count, so a signature never depends on a neighbouring tile. All pixel values below are output pixels of ingest, after dead-pixel replacement.

Block sums
~~~~~~~~~~

The tile's pixels p[y][x] (y, x = 0 to 15 inside the tile) become an 8x8 map of block sums

.. code-block:: text

   X[i][j] = p[2i][2j] + p[2i][2j+1] + p[2i+1][2j] + p[2i+1][2j+1]      (i, j = 0 to 7)

each from 0 to 16,380.

Conv1
~~~~~

Conv1 has 16 filters f = 0 to 15 of 3x3 weights w_f[k] in {+1, -1}, where k = 3 * dr + dc for window row dr and window column dc (0 to 2 each, top left first). Bit k of the filter's kernel field (see Encoder block) is 1 for +1 and 0 for -1. The weight sum is Sw_f = w_f[0] + ... + w_f[8], an odd number from -9 to 9. Conv1 is evaluated at the 6x6 positions (r, c), r and c from 0 to 5, where the window X[r + dr][c + dc] lies inside the tile. With

.. code-block:: text

   A = sum over k of w_f[k] * X[r + dr][c + dc]
   S = sum over k of X[r + dr][c + dc]
   a = 9 * A - Sw_f * S

the output bit is C_f[r][c] = 1 when a >= T1_f and 0 otherwise, where T1_f is the filter's 21-bit two's complement threshold CONV1_THRESH. The response a is that of the zero-mean kernel 9 * w_f - Sw_f, so adding a constant to every pixel of a tile does not change a, and |a| is at most 40 * 16,380 = 655,200. A filter whose nine weights are equal has a = 0 everywhere, so its bits are 1 exactly when T1_f <= 0.

The reset kernels are these, with T1 = 0 for every filter:

.. list-table::
   :header-rows: 1

   * - Filter
     - Kernel
     - Plus-one weights
   * - 0, 1
     - 0x007, 0x1C0
     - top row, bottom row
   * - 2, 3
     - 0x049, 0x124
     - left column, right column
   * - 4, 5
     - 0x038, 0x092
     - middle row, middle column
   * - 6, 7
     - 0x111, 0x054
     - main diagonal, anti-diagonal
   * - 8, 9
     - 0x010, 0x1EF
     - centre, all but the centre
   * - 10, 11
     - 0x01B, 0x1B0
     - top-left 2x2, bottom-right 2x2
   * - 12, 13
     - 0x036, 0x0D8
     - top-right 2x2, bottom-left 2x2
   * - 14, 15
     - 0x155, 0x0BA
     - corners and centre, cross

OR pool
~~~~~~~

Each filter's 6x6 bit map is pooled by 2x2 OR to 3x3:

.. code-block:: text

   Q_f[i][j] = C_f[2i][2j] | C_f[2i][2j+1] | C_f[2i+1][2j] | C_f[2i+1][2j+1]      (i, j = 0 to 2)

The 144 pooled bits form the map M, with bit m = 48 * i + 16 * j + f holding Q_f[i][j].

Conv2 and the signature
~~~~~~~~~~~~~~~~~~~~~~~

Conv2 has 64 filters g = 0 to 63, one per signature bit. Filter g is a weight row of 152 bits: weights W_g[m] in bits 143:0, one for each map bit m, and an 8-bit threshold T2_g in bits 151:144. Its response is the number of map bits that equal their weight,

.. code-block:: text

   p_g = popcount(~(W_g XOR M))      (0 to 144)

and signature bit g is 1 when p_g >= T2_g. A threshold of 0 always gives 1, and one above 144 always gives 0.

The brightness code is T[19:16], where T is the sum of the tile's 256 pixels, so it holds the top four bits of the tile mean T / 256. The saturated count is the number of saturated pixels in the tile (0 to 256).

The generator used for the weight fill and for the hash is xorshift64 on a 64-bit state s. One step is:

.. code-block:: text

   s = s ^ (s << 13)
   s = s ^ (s >> 7)
   s = s ^ (s << 17)

with logical shifts on 64 bits. Seeded with a 32-bit value, the initial state is s0 = {~seed, seed} (the complement in bits 63:32, the seed in bits 31:0), which is never zero. The outputs are r1 = step(s0), r2 = step(r1) and so on.

Weight memory
~~~~~~~~~~~~~

Each channel keeps its 64 conv2 weight rows in its own memory. A row holds 152 data bits and 9 check bits of the SECDED code (see SECDED code).

The rows are written by three writers: host row writes, the fill and the write-back of corrected rows. The fill writes all 64 rows from the channel's WEIGHT_SEED: row g gets weight bits 63:0 from r(3g + 1), bits 127:64 from r(3g + 2), bits 143:128 from bits 15:0 of r(3g + 3), and T2_g = 72. The fill runs after every core reset with the reset seed, so a channel works out of reset with random conv2 weights, and again on a FILL command. A host WRITE command writes one row from the staged WEIGHT_DATA, and a READ command loads one row, corrected, into WEIGHT_DATA. Host commands and the fill run only while the channel is disabled and not busy (see Encoder block), and nothing else writes while they run.

Every read of a row is decoded, whether conv2 reads it for a tile, a READ command reads it, or the walk reads it. The walk reads one row at a time, rows 0 to 63 in turn, in cycles that conv2 and the host commands leave free, so that the rows of a disabled channel are checked too. Every row is read at least once in any 8,192 cycles in which no command runs.

* A read that finds a single error uses the corrected row. The channel holds one write-back of a corrected row. When it holds none, the row is queued for write-back, WEIGHT_ECC.CORRECTED counts and the CORRECTED cause is set. When the same row is already queued, or another row is, nothing is counted or queued, and a later read finds the error again. A queued row is written back corrected in a cycle that no reader uses. So every single error is counted exactly once, when its write-back is queued, whichever reader finds it first.
* A host WRITE of the queued row and a FILL cancel the queued write-back, so a corrected old row never lands over a new one.
* A read that finds an uncorrectable row marks the row bad. If it was not marked already, WEIGHT_ECC.UNCORRECTABLE counts and the ENCODER cause is set. WEIGHT_STATUS.ERROR is high while any row is marked. A host WRITE of the row or a FILL removes the mark.
* A tile for which conv2 read an uncorrectable row is invalid. Conv2 reads every row for every tile, so every tile of the channel is invalid until the row is rewritten.

Parity
~~~~~~

The encoder keeps the rows in progress in a line memory, a pending store and a pair of pooled maps (see the design description). Every field of them carries one even parity bit over the field, the tile column u of the tile it belongs to (6 bits) and bit 0 of its tile row v, and the field is checked against the u and v at which it is used. A stored bit that flips, or a field of the other tile row or of a tile column that differs from the expected one in a single bit, is then a parity error, and a field whose tag differs in an even number of bits is not seen. A tile whose fields show a parity error leaves the encoder invalid. ENC_ERRORS.PARITY counts such tiles, once per tile, and the ENCODER cause is set. A parity error in a tile of a row that is discarded (see Tile order and pacing) is not counted.

Invalid tiles
~~~~~~~~~~~~~

A tile that the encoder marks invalid, for a parity error or an uncorrectable weight row, keeps its signature, brightness and saturated count as computed, gets its lookups and its score, and is handled by learning control and the scorer as an invalid tile (see Learning and scoring).

Tile order and pacing
~~~~~~~~~~~~~~~~~~~~~

Tiles leave the encoder in raster order, one frame after another. After the last tile of a frame follows an end marker, and after the last tile of an aborted frame with a record an abort marker. Markers pass through the hasher and learning control in order and close the frame at the scorer.

The encoder takes each pixel a fixed number of cycles after ingest accepts it. A tile row is ready F = 16 cycles after the encoder takes its last pixel, when that pixel has passed through conv1 and into the pooled maps. Tile j of the row is due 256 * j cycles after the row is ready, and it leaves at its due time or later. Pacing spreads a channel's memory traffic to one tile per 256 cycles. Conv2 works through the tiles of the ready row one at a time, 80 cycles per tile at most. It starts tile k of the tile stream (counted across rows and frames) in the first cycle in which the row is ready, conv2 has finished tile k - 1 and tile k - 2 left the encoder at an earlier edge. The encoder holds at most two finished tiles, so this start rule keeps it from overwriting one. The last row of a frame is released during the first row of the next frame.

The rows of a finished pooled map stay until conv2 has started the row's last tile. If the encoder takes the last pixel of the next tile row at or before the edge at which conv2 starts the previous row's last tile, the encoder has overrun. The frame is aborted with the overrun flag, the new row is discarded, and the rest of the frame is dropped up to the next SOF. OVERRUN is counted and the OVERRUN cause set. A pooled map is never overwritten before conv2 has read it. A frame that overruns on its first tile row still has a record, with no tiles and the aborted and overrun flags, and a later frame error of the same frame changes nothing.

The stall that a row tolerates follows from the start rule. For a row of n >= 3 tiles with tiles leaving at their due times, conv2 starts the last tile at the edge after tile n - 3 leaves, 256 * (n - 3) cycles after the row is ready, while the next row's last pixel comes 256 * n cycles after the row's own last pixel at the earliest. A downstream stall that holds back tile n - 3, or any earlier tile by as much, is therefore tolerated up to 766 - F = 750 cycles, and one more cycle overruns. With the memory supply of any legal slot table such a stall cannot happen.

Bands and hashing
-----------------

HASH_CFG.BANDS gives the number of bands n (1 to 8). Band b takes the signature bytes j with j mod n = b, where byte j is signature bits 8j+7:8j. Its 68-bit key K_b holds those bytes in increasing order from bit 0 (byte b in bits 7:0, byte b + n in bits 15:8, and so on), zeros above them up to bit 63, and the brightness code in bits 67:64.

The hash is H3 with rows r1 to r68 of the generator seeded with HASH_SEED, the same rows for every band. H_b is the XOR of r(i+1) over every bit i set in K_b.

From H_b, with partition size code s (see Partitions):

* the word index is idx_b = H_b[10:0] AND ((64 << s) - 1),
* bit position m (m = 0 to k - 1, k = HASH_CFG.K) is H_b[21+6m:16+6m].

Positions of one band may coincide, in which case the band uses fewer distinct bits.

Bloom memory and partitions
---------------------------

The memory holds 8 * ``BANK_DEPTH`` words of 64 data bits and 8 check bits of the SECDED code (see SECDED code). A word address a has bank a[2:0] and row a >> 3. The AXI window sees word a at byte address 8a. The all-zero word has zero check bits, so clears write zeros only.

A channel's partition is P = 1024 << PARTITION.SIZE words starting at word B = 1024 * PARTITION.BASE. It must be aligned (B a multiple of P) and end inside the memory, and enabled partitions must not overlap. The lower half of the partition is filter A and the upper half filter B. STATUS.ACTIVE_HALF says which one is active, and the other is the shadow. Band b of a tile always uses bank b, so the word of band b in half h is

.. code-block:: text

   a = B + h * P / 2 + 8 * idx_b + b

This address lies inside the partition whatever the hash. With fewer than eight bands, banks n to 7 of the partition are not used by that channel.

SECDED code
-----------

The Bloom memory and the conv2 weight memories use one Hsiao SECDED code at two widths, and the packet ring of the companion compressor will use it at a third. In a code of d data bits and c check bits every codeword bit has a c-bit column. Data bit i takes the i-th c-bit value of weight 3 in increasing numeric order, and when those run out the weight-5 values follow in increasing order. Check bit j takes 1 << j. The rule therefore serves at most C(c, 3) + C(c, 5) data bits.

.. list-table::
   :header-rows: 1

   * - Word
     - Data bits
     - Check bits
     - Data columns
   * - Bloom memory word
     - 64
     - 8
     - bits 0 to 55 of weight 3 (0x07, 0x0B, 0x0D, 0x0E, 0x13, ...), bits 56 to 63 the first eight of weight 5 (0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E, 0x4F, 0x57)
   * - Conv2 weight row
     - 152
     - 9
     - bits 0 to 83 of weight 3 (0x007, 0x00B, 0x00D, 0x00E, 0x013, ...), bits 84 to 151 the first 68 of weight 5 (0x01F, 0x02F, 0x037, ..., 0x136)
   * - Compressor packet ring word
     - 32
     - 7
     - bits 0 to 31 the first 32 of the 35 values of weight 3 (0x07, 0x0B, 0x0D, ..., 0x62)

The check bits are the XOR of the columns of the set data bits, so a word of zeros has zero check bits. On a read the check bits of the stored data are computed again, and the syndrome is those XOR the stored check bits. A zero syndrome means no error. A syndrome equal to one column, of a data bit or a check bit, means a single error in that bit, which is corrected. Any other syndrome means an uncorrectable error, and the data is passed on as stored.

Learning and scoring
--------------------

Learning control handles one tile at a time per channel. It reads the word of each band b < n in the active half (a lookup). Band b is present when all k positions are set in the corrected word. The tile is invalid when the encoder marked it invalid (see Invalid tiles) or any of its lookups found an uncorrectable word. The score is the number of absent bands, n minus the number of present ones.

In learn mode a tile is inserted when it is not invalid, its saturated count is below LEARN.SAT_LIMIT and its score is below LEARN.THRESH. The insert is a read-modify-write (RMW) that sets the k positions in the active word of every absent band and, while shadow inserts are on, a RMW that sets them in the shadow word of every band b < n. The next tile's lookups start only after all inserts of this tile have been granted, so every tile sees the inserts of all earlier tiles of its channel. In watch mode nothing is inserted. TILES.INSERTED counts the tiles that pass the insert decision, including those whose bands were all present already.

The settings marked S in the register map (mode, learn threshold, saturated limit, novelty level, trigger thresholds, aging and swap period, and a pending swap request) are sampled when ingest accepts the first pixel of a frame, and that frame's tiles use them.

Scoring
~~~~~~~

The scorer keeps, per channel and frame:

* a histogram of valid tiles by score (bins 0 to 8) and a bin for invalid tiles,
* the 16 most novel valid tiles, in decreasing score and, for equal scores, in tile order, where a tile enters a full list only with a score above the lowest score in it,
* the number of tiles,
* the trigger.

The trigger counts the valid tiles whose score is at least TRIG_LEVEL.NOVELTY. After each tile, a low trigger goes high when TRIG_THRESH.ON is not zero and the count has reached ON, which sets the channel's trigger event. At the frame's end or abort marker, the trigger goes low if the frame's count is below TRIG_THRESH.OFF. The packet carries the state after that. A disable keeps the trigger state.

The tile-to-score latency runs from the cycle in which the hasher accepts the tile to the cycle in which the scorer takes its score. LATENCY.MAX holds the largest value since reset.

Aging
~~~~~

With CTRL.AGING set, the active and shadow filters swap at a frame boundary of the tile stream, between the last tile of one frame and the first tile of the next. A swap is due when CTRL.SWAP was written before the frame's start was sampled, or when CTRL.PERIOD is not zero and PERIOD frames have ended since the last swap. A SWAP write that completes at the same edge at which ingest accepts the frame's first pixel is sampled by the next frame, not by that one. A swap is taken as follows.

1. Learning control waits until the inserts of the old frame have landed.
2. The shadow becomes active, and the old active half becomes the shadow and is cleared by the channel's clear engine.
3. Shadow inserts stay off until HOLD frames have ended without an abort, with HOLD = max(1, ceil(P / (W * H))). The clear engine's guaranteed rate is one write per 16 cycles per bank and a half has P / 16 words per bank, so the clear lands within P cycles, and HOLD complete frames at one pixel per cycle last at least that long. Nothing waits for the clear, and other channels' clears cannot change what this channel does.
4. A swap that is due during the hold-off, or while a clear of the channel still runs, is deferred to the next frame boundary at which it can be taken. AGING.DEFERRED counts each deferred swap once, however many boundaries it waits.

At most one swap is pending in learning control. A SWAP request or a PERIOD count that falls due while a swap is deferred joins that swap, so one swap is taken and AGING.DEFERRED does not count again. For example, with a hold-off of four frames, SWAP requests sampled by each of the three frames that follow the frame of a swap give one deferral, and the next swap is taken at the fourth frame after the frame of the first swap, once the clear has landed.

The frame in which the swap is taken is the first frame of the hold-off, and STATUS.SHADOW_ON rises when the first item of the frame after the hold-off reaches learning control. A frame that is aborted, for any reason, does not count towards HOLD, because it can end long before W * H cycles have passed. A camera that keeps aborting frames therefore keeps shadow inserts off, and they resume at the first item of the frame that follows the HOLD-th complete frame. For example, with HOLD = 1, a swap taken at frame k and frame k aborted at line 20, frame k + 1 complete and frame k + 2 aborted, shadow inserts resume at frame k + 2. A SWAP request sampled by a frame whose AGING setting is off is discarded, while a swap already deferred stays pending. Aborted frames with a record count as whole frames for PERIOD. The swap and hold-off decisions are taken when the frame's first item (tile or marker) reaches learning control. A request sampled by a frame that leaves no item there (a frame aborted before its first tile row is complete, a frame dropped at the limit of frames in flight, or a frame dropped by a disable before its first item reached learning control) is discarded with that frame.

Disable and enable. A taken swap completes even if the channel is disabled while it waits for the old frame's inserts to land. Disabling a channel ends its hold-off, because the channel cannot be enabled again before its clear has landed. The first frame after the channel is enabled again therefore has shadow inserts if its AGING setting is on and no swap is taken at it, and STATUS.SHADOW_ON follows at that frame's first item. A deferred swap stays pending across the disable, as does a SWAP request that no frame has sampled, and it is taken at the first frame boundary after the enable whose frame has AGING set. The active half and the count of frames for PERIOD are kept. A frame dropped by the disable does not count for PERIOD.

If the clear has still not landed when shadow inserts resume, the first tile of that frame waits for it. This cannot happen with a legal slot table (see Global block), because such a table gives every channel at least the three slots of the default supply. A signature inserted during the hold-off lives until the next swap, and one inserted later lives until the swap after that. A host write to the word replaces the bits that it held, and they are no longer live. This is what "live" means in the no-false-absence property.

Memory access and ordering
--------------------------

Each bank has its own arbiter with six requesters: channels 0 to 3, the scrubber and the host. A channel's clear engine is a requester of that channel.

The bank port alternates read cycles and write cycles. A slot is one read cycle and the write cycle five cycles later, so a slot can carry a read, a write, both, or one RMW. Sixteen slots make a wheel of 32 cycles, and SLOT_TABLE0 and SLOT_TABLE1 give the owner of each slot for all banks. The reset table gives every channel three slots, the scrubber two and the host two:

.. list-table::
   :header-rows: 1

   * - Slot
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
   * - Owner
     - 0
     - 1
     - 2
     - 3
     - S
     - H
     - 0
     - 1
     - 2
     - 3
     - S
     - H
     - 0
     - 1
     - 2
     - 3

At a read cycle the slot goes to its owner if the owner has an eligible request. Otherwise it goes round-robin to the channels and the scrubber. The host uses only its own slots. A request is eligible unless its word is in the bank's interlock table. An owner whose only pending work is a clear write keeps its slot, so that the read half is not given away and its clear engine is sure of its own write halves.

Writes that need no read use the write half. A host write takes the write half of a host slot, whose read half then stays idle. A clear write or initial-clear write takes the write half of any slot that carries no read-modify-write, with the host write first, then the slot owner's clear, then the other clear engines and the scrubber's clear in turn. Both are granted only if their word is not in the interlock table. The slot table is sampled two cycles before the end of each wheel and used from the start of the next one, and after a core reset every slot is unowned until the end of the first wheel.

Every grant is decided in the cycle before it, from the requests present in that cycle and the interlock table as it stands at the grant, and the ready that carries it comes from a flip-flop. A request is therefore never granted in the cycle in which it is first raised. A channel or clear engine may still withdraw a request in the cycle of its grant, and the access is then not made.

A channel whose request is refused at its own slot because its word is in the interlock table holds that word. No scrub RMW or host write to it is granted until the channel's request has been granted or dropped. Without this rule a scrub RMW granted between two of the channel's slots could refuse it again.

Service bound. Let G be the largest distance in slots between consecutive slots of a channel in the table (G = 6 in the reset table). A channel's request at the head of its queue for a bank is granted within 2G + 1 cycles, counting the cycle of the grant, if its word is not in the interlock table at its own slot, and within 4G + 1 cycles otherwise. The extra cycle is that of a request raised in the read cycle of its own slot, which the decision for that slot has not seen. The reset table gives 13 and 25 cycles. For a request that waits across a change of the table, G is taken over the last wheel of the old table followed by the first wheel of the new one, which can be larger than either table's own G (9 when the reset table is followed by itself rotated by nine slots). The bound needs every owner's slots to be at least three slots apart, which the slot table register enforces (see Global block), because an entry stays in the interlock table for about three slots: when one owner has two slots closer together, a single entry can refuse it at both, and the wait can exceed 4G + 1. Scrubber and host requests are served within the same bounds, with G taken over their own slots (21 and 41 cycles with the reset table), as long as no channel request of any kind is for the same word in the slots before theirs and, for the host, the scrubber reads that word at most once from six cycles before the host's wait on. A host write or scrubber clear is granted in the write half of a slot and is counted to that slot's read cycle, so it is granted at most five cycles after these bounds (26 and 46 cycles with the reset table). One raised after the slot's read decision misses that write half, which does not count as a refusal. When a channel does, they wait for its write and for the channel's hold, which the memory testbench has seen stretch the wait to 46 cycles for the scrubber and 87 for the host.

Ordering rules
~~~~~~~~~~~~~~

1. Every bank is linearizable in grant order. An access that writes (RMW, clear write or host write) enters the bank's interlock table at its grant and leaves it when its write lands, and no access to a word in the table is granted. Each slot carries at most one write, so the table has at most three entries.
2. A channel's requests to one bank are granted in the order in which the channel issued them.
3. A RMW writes back whenever the stored codeword differs from the corrected and merged word, that is when it corrected a bit or set a new one. A RMW whose read finds an uncorrectable word writes nothing back and reports the error. A RMW that writes nothing still holds its write half and its interlock entry.
4. Host writes and channel accesses to the same word are not ordered against each other. The result is one of the two orders.
5. Which reader first finds a given single-bit error (a lookup, an insert, the scrubber or the host) depends on timing. Error counters are kept per source and the order is free.

Timing at a bank
~~~~~~~~~~~~~~~~

Lookups, insert RMWs, scrub RMWs and host reads are answered exactly five cycles after their grant, in grant order. A read returns the raw stored data when the word is uncorrectable. A host write is answered two cycles after its grant, once it has landed. The initial clear takes exactly 2 * ``BANK_DEPTH`` cycles of bank time.

Meeting points
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Insert RMW and scrub RMW on one word
     - Grant order. The second reads the first's write. Neither is lost.
   * - Host write and insert RMW on one word
     - Either order (rule 4). The later one sees the earlier one's data, so the result is either the host word or the host word with the inserted bits.
   * - Clear write and scrub RMW on one word
     - Grant order. A scrub RMW granted after the clear reads zeros. One granted before writes back before the clear lands.
   * - Lookup and insert of the same channel
     - Issue order (rule 2).
   * - Lookup and host write on one word
     - Either order. The lookup sees the old or the new word.
   * - An upset in a word between a RMW's read and its write-back
     - If the RMW writes back, the word gets the corrected and merged value and the upset is overwritten. If it writes nothing, the upset stays for a later reader to find.
   * - AXI read and AXI write of one word
     - The read sees the write if the read burst was accepted after the write burst's response, otherwise either.
   * - A single-bit error met by several readers
     - The first one counts it. A lookup does not write back, so a later reader may count it again. The order is free.

Ordering models
~~~~~~~~~~~~~~~

Two Murphi models in ``dv/model/murphi/`` check the rules above before and alongside the RTL (``make model``). The bank model runs one bank cycle by cycle with a channel issuing lookups and insert RMWs in order, the scrubber's RMW, a host write and a clear write, the interlock table and the five-cycle write-back. It checks that every read returns the latest write in grant order, that no write is lost, that a RMW of an uncorrectable word writes nothing, and that every requester can always make progress. The tile model runs one channel's lookups, inserts, swaps, clears and hold-off, and checks that every tile sees all earlier inserts of its channel and that a cleared half never carries a bit from before its clear.

Both are cut down to stay within a few minutes. The bank model has two words of one data bit, a wheel of eight slots that keeps the tightest neighbourhood of the reset table (scrubber, host, channel), one channel, one clear engine, no host reads and at most one damaged word at a time. Progress of the scrubber, host and clears is checked as reachability of an idle state, not as a bound. The tile model has one band, two one-bit words per half, one hold-off frame, and applies an access at its grant, which the bank model justifies. It has no upsets, disable or watch mode.

Each rule can be switched off in the models, and each gives a counterexample that the memory testbench or the learning control testbench replays:

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Counterexample
   * - Host writes check the interlock table
     - A scrub RMW that corrects a bit writes back after a host write to the same word, and the host write is lost
   * - Clear writes check the interlock table
     - An insert RMW writes back after a clear of the same word, and old bits return to a cleared word
   * - A refused channel holds its word
     - A scrub RMW granted between two of the channel's slots refuses it a second time
   * - A swap waits for the old frame's inserts
     - A late insert lands in a half that has already been cleared
   * - Shadow inserts stay off during the hold-off
     - The clear wipes a shadow insert, which reads as absent after the next swap
   * - A tile waits for a clear that is still running
     - The same wipe when shadow inserts resume too early
   * - Lookups follow the previous tile's inserts
     - A lookup overtakes a queued insert and misses it

Scrubbing and errors
--------------------

Initial clear
~~~~~~~~~~~~~

After every core reset the scrubber writes zeros to every word of every bank, all banks in parallel, one write per bank every two cycles. It takes 2 * ``BANK_DEPTH`` cycles plus a few, about 8,200 cycles in the default build. STATUS.INIT_DONE then rises. Because the memory powers up with random content, nothing reads it before then.

Scrub walk
~~~~~~~~~~

With SCRUB_CTRL.ENABLE set, the scrubber visits word addresses 0, 1, 2 and so on to the last word and starts again, one scrub RMW every SCRUB_CTRL.INTERVAL cycles. The first request is raised in the cycle after the initial clear ends, and each later one INTERVAL cycles after the previous one was raised, or in the cycle after the previous one was granted if that is later. Clearing ENABLE pauses the walk at its position, and a request already raised waits for its grant. A word with a single-bit error is written back corrected and counted in SCRUB_ECC. A word with an uncorrectable error is counted and left as it is, and every enabled channel whose partition contains it becomes degraded (STATUS.DEGRADED, the channel's degraded event). The event is raised again at every visit of such a word. A full pass at the reset interval takes 32 * 32,768 = 1,048,576 cycles, 10.9 ms at 96 MHz, in the default build.

Errors by source
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Found by
     - Single-bit error
     - Uncorrectable error
   * - Lookup
     - Data corrected for the decision, not written back, ECC_LOOKUP
     - Tile invalid, ECC_LOOKUP
   * - Insert RMW
     - Written back corrected and merged, ECC_INSERT
     - No write-back, ECC_INSERT
   * - Scrub RMW
     - Written back corrected, SCRUB_ECC
     - Left, channel degraded, SCRUB_ECC
   * - AXI read
     - Corrected data returned, not written back, HOST_ECC
     - SLVERR with the raw data, HOST_ECC

Every single-bit error sets the CORRECTED cause and every uncorrectable one the UNCORRECTABLE cause. A word with an uncorrectable error stays so until a clear or a host write replaces it.

Clear engines
~~~~~~~~~~~~~

Each channel has a clear engine that writes zero words, in all eight banks in parallel, in its channel's slots and in spare write halves. CTRL.CLEAR starts it on the whole partition, and a swap starts it on the new shadow half. The channel is busy until the last write has landed. A running clear always finishes, even when its channel is disabled, and until then the channel stays busy, its locked registers stay locked and it cannot be enabled. This keeps a half from being reused with part of its old content.

Telemetry
---------

Token bucket
~~~~~~~~~~~~

Each channel's token bucket holds a level L in bytes with 16 fraction bits. While the channel is disabled L = TOKEN_DEPTH * 65536. In every cycle while the channel is enabled

.. code-block:: text

   L = min(L - charge + TOKEN_RATE, TOKEN_DEPTH * 65536)

where charge is 104 * 65536 in a cycle that takes a send decision and 0 otherwise. A decision is taken for every frame with a record, two cycles after the cycle in which ingest accepted the frame's last pixel or the pixel that aborted it, or in which the watchdog aborted it. It sends if L >= 104 * 65536 at the start of that cycle, and otherwise it drops. The decision depends only on the channel's own pixel timing.

When the scorer closes the frame, the summary is handled in frame order. A drop decision increments PACKETS.TOKEN_DROPS. A send decision builds the packet into the channel's packet buffer if the buffer is free, and otherwise increments BP_DROPS. The buffer holds one packet and is free again when the packet's last word has been accepted on the downlink. Whether a backpressure drop happens depends on the downlink's timing. Every summary, sent or dropped, advances the frame number and FRAMES.RECORDS.

The downlink sends whole packets from the channel buffers round-robin, never interleaved and never truncated. While a channel is disabled, its decisions and records are discarded without any count or frame number, and a packet already in its buffer is still sent.

Frames in flight
~~~~~~~~~~~~~~~~

A frame is in flight from the cycle in which ingest accepts its pixel (W - 1, 15), which gives it a record, until telemetry takes its summary from the scorer. Each frame in flight holds at most one entry in each of two queues of four entries. The encoder's marker queue holds the frame's end or abort marker until the marker leaves the encoder, and the channel's decision queue in telemetry holds the frame's send decision until the summary is taken.

In normal operation a frame's summary is taken before the next frame of the channel gets its record, so at most one frame is in flight. The next frame needs 16 lines of W pixels of its own before it has a record, which take at least 16 * W = 256 * (W / 16) cycles, 256 cycles for the smallest frame. The summary of a frame is taken at most 256 * (W / 16 - 1) + D cycles after its last pixel. Its last tile row is ready a fixed delay after the last pixel, pacing releases the row's last tile 256 * (W / 16 - 1) cycles after that, and D covers that delay, conv2's work on that tile, its tile-to-score latency of at most 64 cycles and the end marker's way to telemetry. D stays well below 256 cycles as long as learning control takes less than 256 cycles per tile, so that tiles never queue behind each other. Every legal slot table (G at most 6, see Global block) guarantees this: a tile needs at most three accesses per bank in turn, a lookup and two inserts, each granted within 4G + 1 = 25 cycles, and such a table gives the channel at least the three slots of the default supply, so no tile waits for a clear.

Telemetry never holds the scorer back for the downlink. With ``tlm_tready`` low, summaries are still taken as they come and dropped as backpressure drops, so a stalled downlink cannot fill either queue, however long it lasts.

Only a long stall of learning control could hold summaries back, such as a tile that waits for a clear (see Aging) or a channel starved of memory slots, and a legal slot table rules both out. To keep both queues within their depth even then, ingest limits the frames in flight to four. When ingest accepts pixel (W - 1, 15) of a frame while four frames of the channel are in flight, it drops the frame there. The pixel is not used, the frame gets no record (no tiles, marker, token decision, summary or packet), ingest drops pixels up to the next SOF, ERR_PIPE.OVERRUN counts the frame and the OVERRUN cause is set. No frame error is counted. A summary taken by telemetry in an earlier cycle than the one in which the pixel is accepted no longer counts. The count restarts at zero when the channel is disabled. A disable also empties the channel's marker queue and decision queue, and records that reach telemetry while the channel is disabled are taken and dropped, so no summary of a frame from before the disable is paired with a later decision. The watchdog only aborts the frame in ingest, so every frame in flight still sends its summary and leaves the count as usual. Neither queue can overflow, so no summary is lost or paired with another frame's decision. Whether the limit is reached depends on memory timing, and with a legal slot table it is never reached.

Packet format
~~~~~~~~~~~~~

A packet is 104 bytes (26 words), sent in byte order with byte 0 in ``tlm_tdata[31:24]`` of the first word. Multi-byte fields are big-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 1
     - Version 0, type 0, no secondary header, APID: 0b00000 followed by the 11-bit APID
   * - 2 to 3
     - Sequence flags 0b11 followed by the 14-bit sequence count
   * - 4 to 5
     - Packet data length, 97
   * - 6 to 9
     - Frame number: summaries of this channel before this one since reset
   * - 10
     - Flags: bit 0 aborted, 1 trigger, 2 degraded, 3 watchdog, 4 overrun, others 0
   * - 11
     - Channel number
   * - 12 to 13
     - Tile count
   * - 14 to 33
     - Histogram bins 0 to 9 (bin 9 counts invalid tiles), 16 bits each
   * - 34 to 35
     - Token drops of this channel since reset, 16 bits saturating
   * - 36 to 37
     - Backpressure drops of this channel since reset, 16 bits saturating
   * - 38 to 39
     - Zero
   * - 40 to 103
     - Top-16 entries, 4 bytes each: score in bits 7:4 and brightness in bits 3:0, then valid in bit 7, then tile column, then tile row

The sequence count counts the packets of the channel built before this one, modulo 16,384. Unused top-16 entries are zero. The degraded flag is the channel's DEGRADED state when the packet is built. The watchdog and overrun flags say why the frame was aborted, and the trigger flag is the trigger state after the frame.

Downlink framing
~~~~~~~~~~~~~~~~

``tlm_tuser`` is high on the first word of every packet and ``tlm_tlast`` on its last, and both hold with ``tlm_tdata`` while the word waits for ``tlm_tready``. A core reset drops the packet on the downlink at once, so the words already taken of it are never followed by a word with ``tlm_tlast``. A receiver must therefore frame by the start flag: a word with ``tlm_tuser`` high drops any packet that is still open and starts a new one. For example, when ``rst_n`` cuts packet A after its word 50 (of a longer packet) and packet B follows after the reset, the receiver drops the 51 words of A when B's first word arrives and receives B whole. A receiver that framed by ``tlm_tlast`` alone would join A's words to B and lose both.

Registers
---------

The APB4 port reaches 32-bit registers at word-aligned byte offsets in a 4 KB space. The global block sits at 0x000, channel c has its own block at 0x100 + 0x100 * c and its encoder block at 0x800 + 0x100 * c. Offsets of channels that the build does not have, unused offsets and unaligned addresses read as zero and ignore writes, with PSLVERR low. Every access completes with PREADY high in its first access-phase cycle, so APB accesses take exactly two cycles and never gain a wait state. The exceptions are an access that began before the core left reset, and one that begins in the core's first cycle out of reset when the release was too close to a ``clk`` edge to resolve (see Clocks and resets and Wrapper reset). The core drives PREADY, PSLVERR and PRDATA from flip-flops. PSTRB is ignored: every write writes the whole register. PPROT is ignored. As APB requires, PADDR, PWRITE and PWDATA must stay the same from the setup phase to the end of the access, because a write is checked in its setup phase and performed at the end of its access phase.

A written value takes effect at the clock edge that ends the access phase. A read returns the register as it stands in the setup phase, and a write is checked, for its value and for every refusal rule below, at the edge that ends its setup phase. The check uses the state of that setup-phase cycle: ENABLED, BUSY and WEIGHT_BUSY of every channel, INIT_DONE, the partitions and the stored low half of the slot table, exactly as a read whose setup phase falls in the same cycle returns them. A change of this state during the access phase does not change the outcome. For example, a write of a locked field whose setup phase is the last cycle in which STATUS.BUSY reads high is refused, although the channel is idle when the write would land, and one whose setup phase is the first cycle in which BUSY reads low is accepted. A write that completes is seen by the check of the next access, even one that follows back to back. The host registers the units' busy flags before STATUS shows them, so BUSY, CLEARING and WEIGHT_BUSY follow the units one cycle late. BUSY is also high in the cycle after the edge at which a write clears ENABLE, because a unit can still take work at that edge. "TMR" in the tables below means the field is held in three copies with a majority vote and refresh. Every configuration field and every persistent control state is TMR-held. A vote that corrects a disagreeing copy increments TMR_FIXES and sets the TMR error cause.

Access types: RW read and write, RO read only (writes ignored), W1C write one to clear, W1S write one to start (reads as the state noted), RC counter (16-bit, saturating at 0xFFFF, cleared only by core reset, writes ignored).

A write that is refused is ignored as a whole and answered with PSLVERR high, and it sets the CONFIG error cause. Refused writes are:

* a write of a locked field of channel c while the channel is enabled or busy (locked fields are marked L), and any write of its encoder block while it is also weight busy,
* a write of an out-of-range value (the table gives each field's range),
* setting CTRL.ENABLE when the initial clear has not finished, when the channel is busy or weight busy, or when the channel's partition is misaligned, runs past the memory, or overlaps the partition of another channel that is enabled or busy,
* setting CTRL.CLEAR while the channel is enabled or busy, together with ENABLE, or when the channel's partition is misaligned, runs past the memory, or overlaps the partition of another channel that is enabled or busy, because the clear would then write outside the partition or into another channel's filter,
* a write of SLOT_TABLE1 that would make a slot table that is not legal (see Global block).

A write of CTRL that clears ENABLE while keeping other fields is accepted. Writing CTRL with ENABLE already set and unchanged is accepted, and its SOF-sampled fields (S) change.

Fields marked S are sampled when ingest accepts the first pixel of a frame and apply to all tiles of that frame.

Global block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x00
     - ID
     - 31:0
     - RO
     - 0x4D4C4741
     - Block identifier
   * - 0x04
     - BUILD
     - 2:0, 11:8, 31:16
     - RO
     - build
     - Number of channels, log2 of the bank depth (10 or 12), maximum width in pixels (1024)
   * - 0x08
     - STATUS
     - 0, 7:4, 11:8
     - RO
     - 0
     - INIT_DONE (initial clear finished), ENABLED per channel, BUSY per channel
   * - 0x10
     - SLOT_TABLE0
     - 31:0
     - RW TMR
     - 0x10543210
     - Owners of slots 0 to 7 of the next table, four bits each, slot s in bits 4s+3:4s
   * - 0x14
     - SLOT_TABLE1
     - 31:0
     - RW TMR
     - 0x32105432
     - Owners of slots 8 to 15. A write makes the next table the table in use, or is refused (see below)
   * - 0x18
     - SCRUB_CTRL
     - 15:0, 16
     - RW TMR
     - 32, 1
     - INTERVAL (cycles between scrub reads, 8 to 65535), ENABLE
   * - 0x20
     - IRQ_ERR_STATUS
     - 9:0
     - W1C
     - 0
     - Error causes (see Interrupts)
   * - 0x24
     - IRQ_ERR_ENABLE
     - 9:0
     - RW TMR
     - 0
     - Enables onto irq_error
   * - 0x28
     - IRQ_EVT_STATUS
     - 7:0
     - W1C
     - 0
     - Trigger rise per channel (3:0), degraded per channel (7:4)
   * - 0x2C
     - IRQ_EVT_ENABLE
     - 7:0
     - RW TMR
     - 0
     - Enables onto irq_event
   * - 0x30
     - SCRUB_ECC
     - 15:0, 31:16
     - RC
     - 0
     - Errors found by the scrubber: corrected, uncorrectable
   * - 0x34
     - SCRUB_PASSES
     - 15:0
     - RC
     - 0
     - Completed scrub passes
   * - 0x38
     - TMR_FIXES
     - 15:0
     - RC
     - 0
     - Corrected TMR disagreements (one per register per cycle)
   * - 0x3C
     - HOST_ECC
     - 15:0, 31:16
     - RC
     - 0
     - Errors found by AXI reads: corrected, uncorrectable
   * - 0x40
     - AXI_ERRORS
     - 15:0
     - RC
     - 0
     - AXI bursts answered with SLVERR

Slot owner codes are 0 to 3 for channels, 4 for the scrubber, 5 for the host and 15 for none. Codes 6 to 14 and channels the build does not have are treated as none.

The table is changed in two writes. A write of SLOT_TABLE0 only stores the low half of the next table. A write of SLOT_TABLE1 checks the table that its value makes with SLOT_TABLE0 and, if that table is legal, makes it the current table. The memory samples the current table two cycles before the end of each wheel (see Memory access and ordering), so a new table is used from the start of the next wheel, or of the one after if the write lands in the last two cycles of a wheel. A table is legal when it meets these rules, in which only the channels of the build, the scrubber and the host count and unowned slots have no rule:

* every channel of the build owns a slot in any six consecutive slots round the wheel (G is at most 6, so the channel owns at least three slots),
* the scrubber owns at least one slot, and the host one or two,
* any two slots of one owner are at least three slots apart round the wheel (slots 15 and 1 are two apart, so one owner cannot have both).

A write of SLOT_TABLE1 that makes an illegal table is refused, and the current table stays as it was. Both writes are accepted at any time. A read of SLOT_TABLE0 returns the value last written to it, and a read of SLOT_TABLE1 the high half of the current table. The low half of the current table is what SLOT_TABLE0 held at the last accepted write of SLOT_TABLE1, or its reset value. For example, writing SLOT_TABLE0 = 0x10543210 and then SLOT_TABLE1 = 0x32105433 is refused, because channel 3 would own slots 8 and 9 and channel 2 would have a gap of 12 slots, and SLOT_TABLE0 still reads 0x10543210 afterwards.

Channel block
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field (bits)
     - Access
     - Reset
     - Description
   * - 0x00
     - CTRL
     - ENABLE (0)
     - RW TMR
     - 0
     - Channel enable
   * -
     -
     - LEARN (1)
     - RW TMR S
     - 0
     - 1 learn mode, 0 watch mode
   * -
     -
     - AGING (2)
     - RW TMR S
     - 0
     - Shadow inserts and swaps enabled
   * -
     -
     - SWAP (3)
     - W1S
     - 0
     - Request a filter swap. Reads as the pending request until a frame start samples it, and a request written after that sample stays pending for the next frame. STATUS.SWAP_PENDING also covers a swap that learning control has deferred
   * -
     -
     - CLEAR (4)
     - W1S
     - 0
     - Clear the whole partition. Only while disabled and idle. Reads as 0
   * -
     -
     - PERIOD (15:8)
     - RW TMR S
     - 0
     - Automatic swap every PERIOD frames, 0 off, 1 refused
   * - 0x04
     - STATUS
     - ENABLED (0), BUSY (1), ACTIVE_HALF (2), DEGRADED (3, W1C), TRIGGER (4), CLEARING (5), SHADOW_ON (6), SWAP_PENDING (7), WEIGHT_BUSY (8)
     - RO, W1C
     - 0
     - Channel state
   * - 0x08
     - FRAME_SIZE
     - WIDTH (6:0), HEIGHT (22:16)
     - RW TMR L
     - 16, 16
     - Frame size in tiles, 1 to 64 each
   * - 0x0C
     - PARTITION
     - BASE (4:0), SIZE (10:8)
     - RW TMR L
     - see text
     - Base in units of 1,024 words, size code s for 1,024 << s words (0 to 5, and not larger than the memory). Alignment and the end of the partition are checked when ENABLE is set
   * - 0x14
     - HASH_SEED
     - 31:0
     - RW TMR L
     - 0x4A5B0000 + c
     - Hash seed
   * - 0x18
     - HASH_CFG
     - BANDS (3:0), K (10:8)
     - RW TMR L
     - 8, 4
     - Bands 1 to 8, bits per band 1 to 4
   * - 0x1C
     - PIXEL
     - SAT_LEVEL (11:0), FILL (27:16)
     - RW TMR L
     - 0xFFF, 0
     - Saturation level, dead-pixel fill value for column 0
   * - 0x20
     - LEARN
     - THRESH (3:0), SAT_LIMIT (24:16)
     - RW TMR S
     - 9, 256
     - Learn threshold 0 to 9, saturated-pixel limit 0 to 256
   * - 0x24
     - TRIG_LEVEL
     - NOVELTY (3:0)
     - RW TMR S
     - 8
     - Score at which a tile counts as novel, 0 to 8
   * - 0x28
     - TRIG_THRESH
     - ON (12:0), OFF (28:16)
     - RW TMR S
     - 16, 8
     - Trigger thresholds in tiles, 0 to 4096 (ON = 0 disables the trigger)
   * - 0x2C
     - TOKEN_RATE
     - 15:0
     - RW TMR
     - 0x0100
     - Tokens per cycle in 1/65536 byte
   * - 0x30
     - TOKEN_DEPTH
     - 15:0
     - RW TMR
     - 1024
     - Bucket depth in bytes, 104 to 65535
   * - 0x34
     - APID
     - 10:0
     - RW TMR L
     - 0x100 + c
     - CCSDS APID
   * - 0x38
     - WATCHDOG
     - 23:0
     - RW TMR
     - 0x100000
     - Watchdog limit in cycles, 0 off
   * - 0x40 + 4i
     - DEAD[i], i = 0 to 15
     - COLUMN (9:0), ROW (25:16), WHOLE (30), VALID (31)
     - RW TMR L
     - 0
     - Dead-pixel table
   * - 0x80
     - ERR_LINE
     - SHORT (15:0), LONG (31:16)
     - RC
     - 0
     - Short and long lines
   * - 0x84
     - ERR_FRAME
     - MISSING_SOF (15:0), SOF_IN_FRAME (31:16)
     - RC
     - 0
     - Frame start errors
   * - 0x88
     - ERR_EOF
     - EARLY (15:0), LATE (31:16)
     - RC
     - 0
     - Frame end errors
   * - 0x8C
     - ERR_PIPE
     - OVERRUN (15:0), WATCHDOG (31:16)
     - RC
     - 0
     - Overruns (encoder overruns and frames dropped at the limit of frames in flight), watchdog aborts
   * - 0x90
     - FRAMES
     - RECORDS (15:0), ABORTED (31:16)
     - RC
     - 0
     - Frame records handled by telemetry, of which aborted
   * - 0x94
     - TILES
     - SCORED (15:0), INSERTED (31:16)
     - RC
     - 0
     - Tiles scored, tiles inserted
   * - 0x98
     - PACKETS
     - SENT (15:0), TOKEN_DROPS (31:16)
     - RC
     - 0
     - Packets built, summaries dropped for lack of tokens
   * - 0x9C
     - BP_DROPS
     - 15:0
     - RC
     - 0
     - Summaries dropped because the packet buffer was full
   * - 0xA0
     - ECC_LOOKUP
     - CORRECTED (15:0), UNCORRECTABLE (31:16)
     - RC
     - 0
     - Errors found by this channel's lookups
   * - 0xA4
     - ECC_INSERT
     - CORRECTED (15:0), UNCORRECTABLE (31:16)
     - RC
     - 0
     - Errors found by this channel's insert read-modify-writes
   * - 0xA8
     - LATENCY
     - MAX (15:0)
     - RO
     - 0
     - Largest tile-to-score latency in cycles since reset
   * - 0xAC
     - AGING
     - SWAPS (15:0), DEFERRED (31:16)
     - RC
     - 0
     - Swaps taken, swap requests deferred

The reset partition of channel c gives every channel of the build an equal share: size code s = log2(total words / channels / 1024) and BASE = c << s. The default build gives 8,192 words (512 kbit) to each of four channels, and the small build all 8,192 words to its one channel.

Encoder block
~~~~~~~~~~~~~

The encoder block of channel c sits at 0x800 + 0x100 * c. It holds the channel's conv1 weights and thresholds, the weight seed and the indirect access to the conv2 weight rows. Every write to a register of this block, read-only ones included, is refused while the channel is enabled, busy (STATUS.BUSY) or weight busy (STATUS.WEIGHT_BUSY), so weights change only while the channel is disabled and idle. Its unused offsets ignore writes as elsewhere. New weights change every signature, so software clears the partition after loading them. The hardware does not.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field (bits)
     - Access
     - Reset
     - Description
   * - 0x00 + 4i
     - CONV1_KERNEL[i], i = 0 to 7
     - LOW (8:0), HIGH (24:16)
     - RW TMR L
     - see Conv1
     - Kernels of conv1 filters 2i (LOW) and 2i + 1 (HIGH), bit k is weight k, 1 for +1 and 0 for -1
   * - 0x20 + 4f
     - CONV1_THRESH[f], f = 0 to 15
     - T1 (20:0)
     - RW TMR L
     - 0
     - Threshold of conv1 filter f, two's complement. Bits 31:21 are ignored on writes and read as zero
   * - 0x60
     - WEIGHT_SEED
     - 31:0
     - RW TMR L
     - 0x3B1D0000 + c
     - Seed of the fill
   * - 0x64
     - WEIGHT_ROW
     - ROW (5:0)
     - RW TMR L
     - 0
     - Row of the next WRITE or READ command
   * - 0x68 + 4i
     - WEIGHT_DATA[i], i = 0 to 4
     - 31:0 (23:0 for i = 4)
     - RW L
     - 0
     - Staged row bits 32i + 31 to 32i. WEIGHT_DATA[4] holds weights 143:128 in bits 15:0 and T2 in bits 23:16
   * - 0x7C
     - WEIGHT_CMD
     - WRITE (0), READ (1), FILL (2)
     - W1S
     - 0
     - Start one command. Reads as 0. A write with more than one bit set is refused, and one with none does nothing
   * - 0x80
     - WEIGHT_STATUS
     - ERROR (0), READ_ERROR (1)
     - RO
     - 0
     - ERROR: a row is marked uncorrectable. READ_ERROR: the last READ found the row uncorrectable, and WEIGHT_DATA holds its stored data bits uncorrected
   * - 0x84
     - WEIGHT_ECC
     - CORRECTED (15:0), UNCORRECTABLE (31:16)
     - RC
     - 0
     - Weight rows queued for write-back, rows newly marked uncorrectable
   * - 0x88
     - ENC_ERRORS
     - PARITY (15:0)
     - RC
     - 0
     - Tiles made invalid by a parity error in the encoder

WEIGHT_DATA is staging only, held in single flip-flops, because it matters only until the WRITE command that uses it, and a READ back checks what was written.

A command runs from the edge that ends its write. The channel reads STATUS.WEIGHT_BUSY from that edge until the command is done: at most 8 cycles for WRITE and READ, and at most 80 cycles for FILL. After a core reset the fill runs from the core's first cycle out of reset, with WEIGHT_BUSY set, and ends within 80 cycles, long before the initial clear. While WEIGHT_BUSY is set, writes of the encoder block and setting CTRL.ENABLE are refused. WEIGHT_BUSY does not count as busy for the other locked fields or for the partition checks. For example, a WEIGHT_ROW write in the core's first cycle out of reset is refused, and the same write after WEIGHT_BUSY has fallen is accepted and used by the next command.

Interrupts
~~~~~~~~~~

``irq_error`` is registered from the OR of IRQ_ERR_STATUS AND IRQ_ERR_ENABLE, so the pin follows a new cause, a write-one-to-clear or a write of the enables one cycle later. ``irq_event`` is formed likewise from the event registers. Both are low while the core is in reset.

.. list-table::
   :header-rows: 1

   * - Bit
     - Error cause, set by
   * - 0
     - MALFORMED: any malformed frame on any channel
   * - 1
     - OVERRUN: an encoder overrun, or a frame dropped at the limit of frames in flight
   * - 2
     - CORRECTED: a single-bit error found by any reader of the Bloom memory, or a weight row queued for write-back
   * - 3
     - UNCORRECTABLE: a double-bit error found by any reader
   * - 4
     - TMR: a TMR disagreement was corrected
   * - 5
     - WATCHDOG: a channel watchdog fired
   * - 6
     - CONFIG: an APB write was refused
   * - 7
     - AXI: an AXI burst got SLVERR
   * - 8
     - DROP: a summary was dropped (tokens or backpressure)
   * - 9
     - ENCODER: a weight row newly marked uncorrectable, or a tile made invalid by a parity error in the encoder

Watchdog
--------

A channel's watchdog counts the consecutive cycles in which ingest holds a partial frame and accepts no pixel, and restarts at zero at every accepted pixel. When the count reaches WATCHDOG (not zero), the watchdog fires in the next cycle, the frame is aborted as if by a frame error with the watchdog flag, ERR_PIPE.WATCHDOG counts, the WATCHDOG cause is set and the count restarts. The firing cycle is not counted, because the abort leaves ingest without a partial frame, so a frame is aborted at most once, also with a WATCHDOG of 1, and a frame started by a SOF in the firing cycle is counted from the next cycle. For example, with WATCHDOG = 10, a frame that accepts nothing after its pixel in cycle t is aborted in cycle t + 11, and a pixel accepted in cycle t + 11 is handled as if ingest were dropping. Other channels are not touched. A WATCHDOG value of zero turns the watchdog off.

AXI window
----------

The AXI4 slave maps the whole memory, one 64-bit word per 8 bytes, word a at byte address 8a. It takes one write burst and one read burst at a time: ``axi_awready`` is high only while no write burst is in progress (from the AW handshake to the B handshake), and ``axi_arready`` likewise for reads. Both stay low until the initial clear is done.

A burst is refused when its type is not INCR, its size is not 8 bytes, its address is not a multiple of 8, or its last beat lies past the memory. A refused write burst has all its W beats accepted and discarded and gets SLVERR. A refused read burst returns AxLEN + 1 beats with SLVERR and zero data. Every burst that returns SLVERR on any beat, refused or not, counts once in AXI_ERRORS and sets the AXI cause. HOST_ECC counts each corrected or uncorrectable word as its beat is sent.

In an accepted write burst, each beat with all eight strobes set writes its word. A beat with any strobe clear writes nothing and makes the burst's response SLVERR, which also counts in AXI_ERRORS. The B response is sent after every write of the burst has landed. In an accepted read burst each beat returns the corrected word with OKAY, or the raw stored data with SLVERR when the word is uncorrectable (see Errors by source). BID and RID repeat the burst's ID.

Host accesses use only the host's slots in each bank, at most two of every sixteen, so an upload can never take bandwidth from the channels. Consecutive words lie in consecutive banks, so a burst proceeds in all banks in parallel.

Test wrapper
------------

The test wrapper follows the IEEE P1500 serial wrapper architecture (IEEE P1500 Architecture Task Force, "Wrapper Architecture & Instructions"). It has a 3-bit wrapper instruction register (WIR), a one-bit bypass register (WBY) and a wrapper boundary register (WBR) with one cell on every functional input and output bit of ``mlg_core``. Clocks, resets and the wrapper's own pins have no cell. Each cell has a shift stage, which also captures, and an update stage.

Serial port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Pin
     - Dir
     - Description
   * - ``wrck``
     - in
     - Wrapper clock, 25 MHz
   * - ``wrstn``
     - in
     - Wrapper reset, active low, asynchronous
   * - ``wsi``
     - in
     - Serial input
   * - ``wso``
     - out
     - Serial output, changes on the falling edge of ``wrck``
   * - ``selectwir``
     - in
     - High selects the WIR, low the register chosen by the instruction
   * - ``capturewr``, ``shiftwr``, ``updatewr``
     - in
     - Capture, shift and update enables

The wrapper acts only on the rising edge of ``wrck``, with the enables and ``wsi`` sampled there. The selected register is the WIR while ``selectwir`` is high, and otherwise the WBR or WBY as the instruction table gives. At one rising edge:

* with ``shiftwr`` high, the shift stages of the selected register move one place towards ``wso`` and the stage nearest ``wsi`` takes ``wsi``,
* otherwise, with ``capturewr`` high, the shift stages of the selected register capture (see below),
* with ``updatewr`` high, the update stages of the selected register take the shift stages as they were before the edge, whatever the other two enables do.

At every falling edge of ``wrck``, ``wso`` takes the last shift stage of the register selected at that moment. The controller therefore reads the bit that leaves with a shift at the rising edge of that shift, and the register must already be selected in the cycle before the first shift (normally the capture cycle). The WIR shifts its opcode in bit 0 first (``wsi`` enters at bit 2, and bit 0 is next to ``wso``), and its capture loads the current instruction, so the instruction can be read back. WBY captures zero. The new instruction takes effect at the update edge.

Instructions
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Instruction
     - Opcode
     - Between ``wsi`` and ``wso``
     - Function
   * - WS_BYPASS
     - 000
     - WBY
     - Functional mode, the reset value
   * - WS_EXTEST
     - 001
     - WBR
     - Output pins driven from the update stages, input pins captured
   * - WS_PRELOAD
     - 010
     - WBR
     - Shift and update in functional mode, nothing captured
   * - W_CLAMP
     - 011
     - WBY
     - Output pins held at the update stages loaded before
   * - W_SAFE
     - 100
     - WBY
     - Handshakes and interrupts held at safe values
   * - WS_INTEST_RING
     - 101
     - WBR
     - Core inputs driven from the update stages, core outputs captured

Opcodes 110 and 111 act exactly as WS_BYPASS.

In WS_EXTEST and WS_INTEST_RING every cell captures: an input cell takes its pin, and an output cell takes the value that the core drives. In WS_PRELOAD the WBR shifts and updates but ``capturewr`` leaves it unchanged, because the functional values are not stable with respect to ``wrck``. The update stages are written only in the three instructions that select the WBR, and in every other instruction they keep their values. That is how W_CLAMP gets its output values: the controller loads them with WS_PRELOAD (or WS_EXTEST) and then selects W_CLAMP.

The output pins come from the update stages of the output cells in WS_EXTEST and W_CLAMP, and the core's inputs come from the update stages of the input cells in WS_INTEST_RING. In all other cases a cell passes its functional value, and in WS_EXTEST and W_CLAMP the core sees its input pins. These selects act directly from the instruction, at the update edge of the WIR. They are static test-mode paths, so the controller keeps ``clk`` stopped while it changes the WIR or the WBR in these instructions.

Boundary register order
~~~~~~~~~~~~~~~~~~~~~~~

The WBR cell order from ``wsi`` to ``wso`` is the ``mlg_core`` port order of the Ports table: inputs first, then outputs, each bus from bit 0 upwards. Cell 0, next to ``wsi``, holds ``pix_tdata[0]``, and the last cell, next to ``wso``, holds ``irq_event``. A full load therefore shifts the bit for ``irq_event`` first. The WBR has 21N + 356 cells, 20N + 203 for inputs and N + 153 for outputs: 440 in the default build and 377 in the small build.

.. list-table::
   :header-rows: 1

   * - Port
     - First cell, default
     - First cell, small
   * - ``pix_tdata``, ``pix_tuser``, ``pix_tlast``, ``pix_tvalid``
     - 0, 64, 72, 76
     - 0, 16, 18, 19
   * - ``tlm_tready``
     - 80
     - 20
   * - ``apb_paddr``, ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - 81, 93, 94, 95
     - 21, 33, 34, 35
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - 96, 128, 132
     - 36, 68, 72
   * - ``axi_awid``, ``axi_awaddr``, ``axi_awlen``, ``axi_awsize``, ``axi_awburst``, ``axi_awvalid``
     - 135, 139, 157, 165, 168, 170
     - 75, 79, 97, 105, 108, 110
   * - ``axi_wdata``, ``axi_wstrb``, ``axi_wlast``, ``axi_wvalid``
     - 171, 235, 243, 244
     - 111, 175, 183, 184
   * - ``axi_bready``
     - 245
     - 185
   * - ``axi_arid``, ``axi_araddr``, ``axi_arlen``, ``axi_arsize``, ``axi_arburst``, ``axi_arvalid``
     - 246, 250, 268, 276, 279, 281
     - 186, 190, 208, 216, 219, 221
   * - ``axi_rready``
     - 282
     - 222
   * - ``pix_tready``
     - 283
     - 223
   * - ``tlm_tdata``, ``tlm_tlast``, ``tlm_tuser``, ``tlm_tvalid``
     - 287, 319, 320, 321
     - 224, 256, 257, 258
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - 322, 354, 355
     - 259, 291, 292
   * - ``axi_awready``, ``axi_wready``
     - 356, 357
     - 293, 294
   * - ``axi_bid``, ``axi_bresp``, ``axi_bvalid``
     - 358, 362, 364
     - 295, 299, 301
   * - ``axi_arready``
     - 365
     - 302
   * - ``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast``, ``axi_rvalid``
     - 366, 370, 434, 436, 437
     - 303, 307, 371, 373, 374
   * - ``irq_error``, ``irq_event``
     - 438, 439
     - 375, 376

W_SAFE
~~~~~~

W_SAFE drives every valid and ready output (``pix_tready``, ``tlm_tvalid``, ``axi_awready``, ``axi_wready``, ``axi_bvalid``, ``axi_arready``, ``axi_rvalid``) and both interrupts to zero at the pins, and drives the core's view of every valid and ready input (``pix_tvalid``, ``tlm_tready``, ``axi_awvalid``, ``axi_wvalid``, ``axi_bready``, ``axi_arvalid``, ``axi_rready``) to zero, so no transfer can complete on either side. Data, ID, response, last and user signals are not forced: ``tlm_tdata``, ``tlm_tlast``, ``tlm_tuser``, ``apb_prdata``, ``apb_pslverr`` and the AXI outputs other than valid and ready show what the core drives, and the core sees the other input pins.

The W_SAFE select is a flip-flop of its own in the ``wrck`` domain, loaded at the WIR update edge, so that no decode of several instruction bits can glitch into the ``clk`` domain. It passes a two-flop synchronizer into the ``clk`` domain, and the forcing of both sides of every handshake switches on the same edge, so entering or leaving W_SAFE loses or duplicates no transfer. The select is sampled at the first rising edge of ``clk`` after the ``wrck`` edge that updates the WIR, and the forcing changes just after the second. On entry, a handshake can still complete at that second edge and none completes at a later one. On exit, handshakes can complete again from the third edge. When the two clock edges are too close to resolve, all of this comes one ``clk`` edge later, so tests accept both. ``clk`` must run for W_SAFE to take effect.

APB is held only between accesses. An access is open in the core from the edge at which the core sees ``apb_psel`` high until the edge at which it completes. Once W_SAFE is in force, the hold starts in the first cycle in which no access is open, so an access in progress completes first. While APB is held, the core sees ``apb_psel`` and ``apb_penable`` low and ``apb_pready`` is low at the pins. The hold ends at the edge at which W_SAFE ends. In the cycle after that edge the core sees ``apb_psel`` from the pin with ``apb_penable`` low, a fresh setup phase, while ``apb_pready`` stays low at the pins, and from the next cycle both sides pass as they are. An access that the host started while APB was held therefore completes at the second edge after the hold ends, with ``apb_pready`` at the pins, and a write is performed exactly once.

Test instructions and the core clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In WS_EXTEST, WS_INTEST_RING and W_CLAMP the core clock is controlled by the test controller, which applies one ``clk`` pulse per update of the WBR, after the update, with ``capturewr`` following the pulse. For example, one WS_INTEST_RING step shifts the core inputs in, updates, pulses ``clk`` once, captures the core outputs and shifts them out while shifting the next inputs in. Neither the W_SAFE forcing nor the APB hold acts in these instructions, not even right after W_SAFE or around a core reset, so the core sees the update stages (or the input pins) from the first ``clk`` pulse, and the output cells capture what the core drives. The APB port follows the update stages as they are, so the controller must give every access its setup phase, also in the core's first cycle out of reset. An access phase without one breaks the APB protocol, and what the core then does is not specified. The core has seen test values in these instructions, so it must be reset with ``rst_n`` before it returns to functional use.

Wrapper reset
~~~~~~~~~~~~~

``wrstn`` low clears the WIR (to WS_BYPASS), WBY, every shift and update stage of the WBR, and ``wso``, and the wrapper ignores its enables until ``wrstn`` rises. The core keeps running. In WS_BYPASS and WS_PRELOAD this changes nothing at the functional ports. From W_SAFE the forcing ends through the synchronizer exactly as after a WIR update, counting from the fall of ``wrstn``, with the APB replay above. From a test instruction the pins and the core's inputs return to their functional values at once, and the core must be reset before functional use. The one exception is a test instruction entered from W_SAFE with fewer than two ``clk`` edges since: the W_SAFE synchronizer still holds W_SAFE, so the forcing acts again until it has followed the reset WIR, as after any exit from W_SAFE.

``rst_n`` alone leaves the WIR, WBY and WBR as they are. Outside the test instructions the W_SAFE forcing is in force while the core is in reset, that is while ``rst_n`` is low and up to the second rising edge of ``clk`` after it rises, the edge at which the core leaves reset, and from then on it follows the instruction again. The forcing and the APB hold are released by the core's own synchronized reset, so they never end before the core leaves reset, even when ``rst_n`` rises too close to a ``clk`` edge to be resolved. In that case they can also end one edge after the core leaves reset, and tests accept both. An APB access that begins in the core's first cycle out of reset then completes at edge 5 instead of edge 4. Outside W_SAFE this cannot be seen at the pins, because the core drives every valid and ready output low in reset and its inputs are ignored. In W_SAFE the forcing holds through the core reset without a gap. APB follows the same rule: the hold ends at edge 2 and the core then sees a fresh setup phase, so an access that the host holds through a core reset completes at edge 4 outside W_SAFE, as specified under Clocks and resets, and only after W_SAFE ends in W_SAFE.

Lossless tile compressor
========================

The compressor is a companion block with its own top, ``mlg_cmp_top``, which places ``mlg_cmp_core`` inside a P1500 test wrapper of its own. The payload processor reads the detector's frame packets, picks the novel tiles from their top-16 lists and triggers, and streams those tiles from its frame store into the compressor. The compressor codes each tile losslessly into one CCSDS Space Packet that can be decoded alone, so a lost packet costs no more than its own tile. The coding follows the structure of the adaptive Rice coder of the CCSDS lossless data compression recommendation (a predictor, a bounded mapping and a choice of code options per block of 16 samples), but every code, option ID and bit order is defined here, and the compressor claims no conformance to that recommendation.

This part specifies what can be seen at the compressor's ports and registers. The compressor shares no state with the detector.

Compressor ports
----------------

All functional ports are synchronous to ``clk``. Streams and the APB port follow the same rules as the detector's.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion, release synchronized in ``mlg_cmp_top``
   * - ``til_tdata``
     - in
     - 32
     - Tile input: a descriptor, or two pixels (left pixel in bits 15:0)
   * - ``til_tuser``
     - in
     - 1
     - High on a descriptor beat
   * - ``til_tlast``
     - in
     - 1
     - High on the last pixel beat of a tile
   * - ``til_tvalid``, ``til_tready``
     - in, out
     - 1, 1
     - Tile input handshake
   * - ``pkt_tdata``
     - out
     - 32
     - Packet output, byte 0 of a word in bits 31:24
   * - ``pkt_tuser``
     - out
     - 1
     - High on the first word of a packet
   * - ``pkt_tlast``
     - out
     - 1
     - High on the last word of a packet
   * - ``pkt_tvalid``, ``pkt_tready``
     - out, in
     - 1, 1
     - Packet output handshake
   * - ``apb_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``apb_pstrb``
     - in
     - 4
     - APB4 write strobes, ignored
   * - ``apb_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``apb_prdata``
     - out
     - 32
     - APB4 read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``irq_error``, ``irq_event``
     - out
     - 1 each
     - Level interrupts, active high

``mlg_cmp_top`` adds the wrapper pins ``wrck``, ``wrstn``, ``wsi``, ``wso``, ``selectwir``, ``capturewr``, ``shiftwr`` and ``updatewr``.

Tiles
-----

A tile is one descriptor beat followed by 128 pixel beats. Pixel beat b (0 to 127) holds the pixels of tile row b / 8 at columns 2 * (b mod 8) (bits 15:0) and 2 * (b mod 8) + 1 (bits 31:16), so the beats run in raster order. A pixel has 12 significant bits, and its bits 15:12 must be zero. ``til_tlast`` is set on pixel beat 127 only.

.. list-table:: Descriptor beat
   :header-rows: 1

   * - Bits
     - Field
   * - 31:30
     - Reserved, must be zero
   * - 29:28
     - Channel c
   * - 27:16
     - Frame count, the low 12 bits of the detector's frame number
   * - 15:10
     - Tile row
   * - 9:4
     - Tile column
   * - 3:0
     - Score

The compressor copies the descriptor into the packet and uses only the channel and the reserved bits itself.

Input states
~~~~~~~~~~~~

The input is in one of four states: disabled, waiting (for a first descriptor, silently), idle (between tiles) and in a tile. After reset it is disabled. Each accepted beat is handled in the state that the input is in before the edge at which it is accepted, and with the register values before that edge.

* Disabled (CTRL.ENABLE clear): every beat is accepted and discarded, with no count. The edge that sets ENABLE moves the input to waiting.
* Waiting: pixel beats are discarded with no count. A descriptor beat is checked as below.
* Idle: a pixel beat is malformed (NO_DESCRIPTOR). A descriptor beat is checked as below.
* In a tile: a pixel beat is checked as below. A descriptor beat drops the open tile (DESC_IN_TILE) and is then checked as below, so it can start the next tile.

A descriptor beat is checked in this order, and the first rule that applies decides. With ``til_tlast`` set it is malformed (LAST_ON_DESCRIPTOR). With a reserved bit set it is malformed (RESERVED). When bit c of CHANNEL_MASK is clear it is malformed (CHANNEL_OFF). Otherwise the tile is admitted and the input is in that tile, expecting pixel beat 0.

A pixel beat b in a tile is checked in this order. With bits 15:12 of either pixel set it is malformed (PIXEL_RANGE). With ``til_tlast`` set and b < 127 it is malformed (EARLY_LAST). With b = 127 and ``til_tlast`` clear it is malformed (MISSING_LAST). Otherwise the pixels are taken, and beat 127 ends the tile, which then has its packet, increments TILES_ACCEPTED, and leaves the input idle.

A malformed beat counts once in its DROP counter and sets the MALFORMED error cause. A malformed pixel beat, or a descriptor beat that is malformed itself, drops the tile that is open (if any) and moves the input to waiting, so the input discards beats up to the next descriptor beat without further counts. A dropped tile produces no packet and no sequence count, and it takes no place in the output. A DESC_IN_TILE drop counts in DROP_DESC_IN_TILE, and the descriptor that caused it can be malformed as well and then counts in its own counter too.

The edge that clears CTRL.ENABLE drops a tile that is open at the input (its last beat not accepted), counts it in DROP_DISABLED without the MALFORMED cause, and moves the input to disabled. A tile whose last beat was accepted before that edge, or at it, is still coded and sent, also when it is still in the pipeline. Setting ENABLE again takes effect at the next descriptor beat, and the beats before it are not counted.

Admission and ``til_tready``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tile takes room in the packet ring and in the packet queue from its admission. The ring holds 512 code words and the queue 8 packets. An admitted tile holds a queue entry and 99 ring words (the largest tile code, see Code length) until its code is complete. It then holds its entry and its own code words until the last word of its packet is accepted at the output. A tile that is dropped after admission gives back its entry and all its ring words when the drop has passed the pipeline. There is room for a descriptor when a queue entry is free and 99 ring words are free.

``til_tready`` is low in reset. Outside reset it is high while CTRL.ENABLE is clear. With ENABLE set it is low exactly when ``til_tuser`` is high and there is no room, so the input can stall only on a descriptor beat, and it stalls every descriptor beat (malformed or not) until there is room. ``til_tready`` therefore depends on ``til_tuser`` in the same cycle. Room that is given back shows at ``til_tready`` within four cycles. With ``pkt_tready`` high the input never stalls, because a tile takes 129 beats and its packet at most 104 output cycles.

Coding
------

Prediction and mapping
~~~~~~~~~~~~~~~~~~~~~~

Let x(r, k) be the pixel in tile row r and column k (0 to 15). Pixel (0, 0) is the reference sample. It is sent raw and its mapped value δ(0, 0) is 0 by definition. Every other pixel has a prediction p from its neighbours inside the tile, with a = x(r, k - 1), b = x(r - 1, k) and d = x(r - 1, k - 1):

* row 0 (k > 0): p = a,
* column 0 (r > 0): p = b,
* otherwise, the median edge detector: p = min(a, b) when d >= max(a, b), p = max(a, b) when d <= min(a, b), and p = a + b - d otherwise.

p lies from 0 to 4,095. With Δ = x - p and θ = min(p, 4095 - p), the mapped value is

* δ = 2Δ when 0 <= Δ <= θ,
* δ = 2|Δ| - 1 when -θ <= Δ < 0,
* δ = θ + |Δ| otherwise.

Every δ lies from 0 to 4,095, and the mapping is one to one for a given p. For example, with p = 4,000 (θ = 95), x = 3,998 gives δ = 3, x = 4,001 gives δ = 2, and x = 3,800 gives δ = 95 + 200 = 295.

Blocks and options
~~~~~~~~~~~~~~~~~~

Tile row r is block r, the 16 values δ(r, 0) to δ(r, 15). Block 0 includes δ(0, 0) = 0, so every block codes exactly 16 values. FS(m) below is the fundamental sequence of m: m zeros followed by a one, m + 1 bits. Bits are written MSB first.

.. list-table::
   :header-rows: 1

   * - Option
     - ID (binary)
     - Code after the ID
     - Bits
   * - Zero-block run
     - 00000
     - FS(n - 1) for a run of n all-zero blocks
     - 5 + n
   * - Second extension
     - 00001
     - FS(γ) for each pair (δ0, δ1), (δ2, δ3) ... (δ14, δ15), with γ = (u + v)(u + v + 1) / 2 + v for the pair (u, v)
     - 5 + Σ(γ + 1)
   * - Fundamental sequence (k = 0)
     - 0001
     - FS(δ) for each of the 16 values
     - 4 + Σ(δ + 1)
   * - Split, k = 1 to 10
     - k + 1 in 4 bits (0010 to 1011)
     - FS(δ >> k) for each of the 16 values, then the low k bits of each of the 16 values
     - 4 + Σ((δ >> k) + 1) + 16k
   * - No compression
     - 1111
     - each of the 16 values in 12 bits
     - 196

IDs 1100, 1101 and 1110 are not used. A block whose 16 values are all zero is never coded on its own. It joins a zero-block run, which ends at the next block that has a nonzero value, or at the end of the tile, and the run's code is placed at that point, before the code of the block that ended it. A run holds 1 to 16 blocks.

Every other block takes the option with the fewest bits among second extension, fundamental sequence, split with k = 1 to 10 and no compression. On equal bits the option whose ID is the lowest binary number wins, taking 00001 as lower than 0001 (the order is the table's). Second extension is not a candidate when any pair has u + v >= 32, because it would then cost more than no compression.

A tile's code is the reference sample in 12 bits, then the codes of blocks 0 to 15 in order with the zero-block runs in their places. The code length L is the number of these bits, from 33 (a flat tile: 12 bits and a run of 16 blocks, 21 bits) to 3,148 (12 + 16 x 196). The code is padded with zero bits to a multiple of 32 and split into N = ceil(L / 32) code words, the first bit of the code in bit 31 of the first word. N is at most 99.

A decoder reads the reference sample, then per block reads 4 bits, and when they are 0000 a fifth bit that tells a zero-block run (0) from second extension (1), and so on until 16 blocks are known. Every code is therefore decodable from the packet alone.

Upsets inside the coder
~~~~~~~~~~~~~~~~~~~~~~~~

The coder keeps the δ of each block in a block store with one even parity bit per value while it chooses the option, and codes the block from the stored values. A block whose stored values fail parity when they are read is coded with no compression from the stored values, counts once in PARITY_ERRORS, sets the PARITY cause and poisons the packet. The chosen option is TMR-held. The packer never places more than 99 words for one tile. A code that would need more (which only a fault in the coder can cause) is cut after word 99, which then hold its first 3,168 bits, the code length field says 3,168, the tile counts in OVERRUNS, sets the OVERRUN cause and its packet is poisoned. In all these cases the packet keeps its length limit, and no other packet changes.

Packets
-------

Each admitted tile whose last beat is accepted becomes one CCSDS Space Packet of 5 + N words, at most 104. Packets leave in the order in which their tiles were admitted. Multi-byte fields are big-endian, and byte 0 of a word is in bits 31:24.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 1
     - Bits 15:13 version 0, bit 12 type 0, bit 11 secondary header flag 1, bits 10:0 the APID of channel c
   * - 2 to 3
     - Sequence flags 0b11 followed by the 14-bit sequence count of channel c
   * - 4 to 5
     - Packet data length, 4 * (5 + N) - 7
   * - 6 to 9
     - The descriptor beat as received
   * - 10 to 11
     - Code length L in bits
   * - 12 to 13
     - CRC-16 of the tile's raw pixels
   * - 14 to 15
     - Zero
   * - 16 to 4N + 15
     - Code words 1 to N
   * - 4N + 16 to 4N + 19
     - Error control word: 16 zero bits, then the CRC-16 of bytes 0 to 4N + 15 as they are sent

CRC-16 here is the CCITT polynomial x^16 + x^12 + x^5 + 1, with the register set to 0xFFFF, bits taken MSB first, and no final inversion (the check value of the ASCII string "123456789" is 0x29B1). The raw-pixel CRC runs over the 256 pixels in raster order, each as two bytes with the high byte first (bits 15:12 zero), and is computed at the input before any processing, so the ground can check every decoded tile end to end. The sequence count of channel c counts the packets of channel c sent before this one since reset, modulo 16,384. The APID is the value that APIDc holds in the cycle before the edge at which the packet's first word is first presented at the port, so a write that completes at that edge applies to the next packet. The sequence count of the channel advances for the next packet at that edge, and SEQ_COUNTc shows it within four cycles.

``pkt_tuser`` is high on the first word of every packet and ``pkt_tlast`` on its last word. Once a packet's first word is valid, ``pkt_tvalid`` stays high until the packet's last word is accepted, so a packet is sent in one burst that is never cut short outside reset (at the pins, W_SAFE can still hold it). Between packets ``pkt_tvalid`` can stay low for some cycles. A packet's first word is presented no later than 40 cycles after the edge at which its tile's last beat is accepted, when the output is idle at that edge and ``pkt_tready`` is high.

A receiver drops a packet that is open (its first word seen, its last not) when another first word arrives. That only happens after a core reset cut a packet, and it keeps the next packet whole.

Poisoned packets
~~~~~~~~~~~~~~~~

A packet is poisoned when any of these happened to it: a code word was uncorrectable when it was read from the ring, a block of its tile failed parity in the block store, its queue entry failed parity, or its code was cut at 99 words. A poisoned packet has the same layout and length, but its whole error control word is inverted, so that the ground rejects it. It counts once in POISONED and sets the POISONED cause. Other packets are not changed.

Packet ring
~~~~~~~~~~~

Code words wait in a ring of 512 words, each with the 7 check bits of the SECDED code (see SECDED code). After reset the first code word goes to ring address 0, and the code words of every tile that is not dropped follow in order, wrapping from 511 to 0. The words of a dropped tile are overwritten by the next tile, which starts at the dropped tile's first address. Data bits 31:0 of a ring word sit in the ring's 32-bit macro and check bits 6:0 in bits 6:0 of its 8-bit macro at the same address, with bit 7 written as zero.

Every code word is corrected as its packet is sent. A single-bit error counts in RING_CORRECTED and sets the CORRECTED cause. An uncorrectable word is sent as its stored data bits, counts in RING_UNCORRECTABLE, sets the UNCORRECTABLE cause and poisons the packet.

In cycles in which the packetizer does not read the ring, for example while ``pkt_tready`` is low, the ring's read port walks the code words of complete packets that wait in the queue, in ring order, and a word with a single-bit error is written back corrected in a cycle in which the packer does not write. Every single-bit error in a waiting word is counted once in RING_CORRECTED, whether the walk or the sending finds it, and a write-back never lands on a word that has already been sent. A double-bit error is left as it is and found when the word is sent. With upsets at a rate of one per 10,000 cycles, single errors therefore cannot pile up into double errors during a long hold-off.

Compressor registers
--------------------

The APB4 port reaches 32-bit registers at word-aligned byte offsets in a 4 KB space. Unused offsets and unaligned addresses read as zero and ignore writes. PSTRB and PPROT are ignored, and PSLVERR is always low, because no write is refused. Every access takes exactly two cycles, with PREADY high in the first access-phase cycle. PREADY and PRDATA come from flip-flops, and PSLVERR is tied low. A read returns the register as it was in the setup-phase cycle, and a write takes effect at the edge that ends the access phase. Reset and W_SAFE act on the APB port as in the detector (see Clocks and resets, W_SAFE and Wrapper reset), so the first access after ``rst_n`` rises completes at edge 4 at the earliest.

Access types: RW read and write, RO read only, W1C write one to clear, RC counter (32-bit, saturating at 0xFFFFFFFF, cleared only by core reset, writes ignored). TMR fields are held in three copies with a majority vote and refresh, and a vote that corrects a copy increments TMR_FIXES and sets the TMR cause. Fields not listed read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0x4D4C4743
     - Block identifier
   * - 0x004
     - CTRL
     - 0
     - RW TMR
     - 0
     - ENABLE (see Input states)
   * - 0x008
     - CHANNEL_MASK
     - 3:0
     - RW TMR
     - 0xF
     - Bit c set accepts descriptors of channel c, sampled at each descriptor beat
   * - 0x00C
     - STATUS
     - 0, 1
     - RO
     - 0, 1
     - ENABLE, IDLE (no tile open at the input or in the pipeline, the queue empty and no packet being sent)
   * - 0x010 + 4c
     - APIDc, c = 0 to 3
     - 10:0
     - RW TMR
     - 0x7E0 + c
     - APID of channel c
   * - 0x020
     - HOLDOFF_LIMIT
     - 23:0
     - RW TMR
     - 0
     - Hold-off event limit in cycles, 0 turns the event off
   * - 0x030
     - IRQ_ERR_STATUS
     - 6:0
     - W1C
     - 0
     - Error causes
   * - 0x034
     - IRQ_ERR_ENABLE
     - 6:0
     - RW TMR
     - 0
     - Error interrupt enables
   * - 0x038
     - IRQ_EVT_STATUS
     - 1:0
     - W1C
     - 0
     - Event causes
   * - 0x03C
     - IRQ_EVT_ENABLE
     - 1:0
     - RW TMR
     - 0
     - Event interrupt enables
   * - 0x040
     - TILES_ACCEPTED
     - 31:0
     - RC
     - 0
     - Tiles whose last beat was accepted well formed
   * - 0x044
     - PACKETS_SENT
     - 31:0
     - RC
     - 0
     - Packets whose last word was accepted
   * - 0x048
     - WORDS_SENT
     - 31:0
     - RC
     - 0
     - Packet words accepted
   * - 0x04C
     - RING_CORRECTED
     - 31:0
     - RC
     - 0
     - Ring words with a single-bit error, each counted once
   * - 0x050
     - RING_UNCORRECTABLE
     - 31:0
     - RC
     - 0
     - Ring words sent uncorrectable
   * - 0x054
     - POISONED
     - 31:0
     - RC
     - 0
     - Poisoned packets sent
   * - 0x058
     - PARITY_ERRORS
     - 31:0
     - RC
     - 0
     - Blocks that failed parity in the block store, and queue entries that failed parity
   * - 0x05C
     - TMR_FIXES
     - 31:0
     - RC
     - 0
     - TMR corrections, one per register and vote
   * - 0x060
     - OVERRUNS
     - 31:0
     - RC
     - 0
     - Tile codes cut at 99 words
   * - 0x064
     - HOLDOFFS
     - 31:0
     - RC
     - 0
     - Hold-off events
   * - 0x080
     - DROP_NO_DESCRIPTOR
     - 31:0
     - RC
     - 0
     - Pixel beats with no tile open
   * - 0x084
     - DROP_DESC_IN_TILE
     - 31:0
     - RC
     - 0
     - Tiles cut by a descriptor beat
   * - 0x088
     - DROP_EARLY_LAST
     - 31:0
     - RC
     - 0
     - ``til_tlast`` before pixel beat 127
   * - 0x08C
     - DROP_MISSING_LAST
     - 31:0
     - RC
     - 0
     - Pixel beat 127 without ``til_tlast``
   * - 0x090
     - DROP_LAST_ON_DESCRIPTOR
     - 31:0
     - RC
     - 0
     - Descriptor beats with ``til_tlast``
   * - 0x094
     - DROP_RESERVED
     - 31:0
     - RC
     - 0
     - Descriptors with a reserved bit set
   * - 0x098
     - DROP_PIXEL_RANGE
     - 31:0
     - RC
     - 0
     - Pixel beats with bits 15:12 of a pixel set
   * - 0x09C
     - DROP_CHANNEL_OFF
     - 31:0
     - RC
     - 0
     - Descriptors of a channel whose CHANNEL_MASK bit is clear
   * - 0x0A0
     - DROP_DISABLED
     - 31:0
     - RC
     - 0
     - Tiles open at the input when ENABLE was cleared
   * - 0x0C0 + 4c
     - SEQ_COUNTc, c = 0 to 3
     - 13:0
     - RO
     - 0
     - Sequence count of the next packet of channel c

The counters follow their events with a delay of at most four cycles. The RC counters are not TMR-held. SEQ_COUNTc reads the sequence count of channel c, which is TMR-held control state.

.. list-table:: Compressor interrupt causes
   :header-rows: 1

   * - Bit
     - Error cause (IRQ_ERR_STATUS), set by
   * - 0
     - MALFORMED: any DROP count except DROP_DISABLED
   * - 1
     - CORRECTED: a ring word with a single-bit error
   * - 2
     - UNCORRECTABLE: a ring word sent uncorrectable
   * - 3
     - PARITY: a parity error in the block store or the queue
   * - 4
     - TMR: a TMR copy corrected
   * - 5
     - POISONED: a poisoned packet sent
   * - 6
     - OVERRUN: a tile code cut at 99 words

.. list-table::
   :header-rows: 1

   * - Bit
     - Event cause (IRQ_EVT_STATUS), set by
   * - 0
     - HOLDOFF: the output held off for HOLDOFF_LIMIT cycles
   * - 1
     - PACKET: a packet's last word accepted

A cause is set in the cycle after its event and stays set until software writes one to it. ``irq_error`` is high in every cycle in which any bit of IRQ_ERR_STATUS AND IRQ_ERR_ENABLE is set, and ``irq_event`` likewise. Both come from flip-flops and are low in reset.

The hold-off count counts the edges at which ``pkt_tvalid`` is high and ``pkt_tready`` is low, as the core sees them, and restarts at zero at every edge at which a word is accepted or ``pkt_tvalid`` is low. When it reaches HOLDOFF_LIMIT (not zero), HOLDOFFS counts, the HOLDOFF cause is set, and the count then stays where it is until it restarts, so one hold-off raises one event. While W_SAFE forces the handshakes the count stops and keeps its value, so test mode never raises the event. Nothing is dropped when the output is held off: the input stalls at its next descriptor once the ring or queue is full.

Compressor reset
----------------

``rst_n`` resets the whole compressor core and leaves its wrapper alone. The release is synchronized with two flip-flops in ``mlg_cmp_top``, exactly as in ``mlg_top``. While the core is in reset, ``til_tready``, ``pkt_tvalid``, ``apb_pready`` and both interrupts are low. At the edge at which the core leaves reset, ``til_tready`` becomes high (the input is disabled, so it discards), and APB accesses work as in the detector. A reset empties the ring, the queue and the pipeline, clears every counter and sequence count and sets every register to its reset value. A packet that was being sent is cut without ``pkt_tlast``, and the next packet begins with ``pkt_tuser`` high. The ring's SRAM needs no clearing after reset, because a word is always written before it is read.

Compressor wrapper
------------------

The compressor's wrapper uses the detector's WIR, WBY, boundary cell and W_SAFE units, the same serial port, the same six instructions with the same opcodes, and the same rules for test instructions, W_SAFE and wrapper reset (see Test wrapper). W_SAFE drives ``til_tready``, ``pkt_tvalid`` and both interrupts to zero at the pins and drives the core's view of ``til_tvalid`` and ``pkt_tready`` to zero, all on one ``clk`` edge. ``pkt_tdata``, ``pkt_tuser`` and ``pkt_tlast`` are not forced. APB is held only between accesses, as in the detector.

The WBR has one cell on every functional bit of ``mlg_cmp_core``, 162 in all, 90 for inputs and 72 for outputs, in the port order of the Compressor ports table from ``wsi`` to ``wso``, inputs first, each bus from bit 0 upwards.

.. list-table::
   :header-rows: 1

   * - Port
     - First cell
   * - ``til_tdata``, ``til_tuser``, ``til_tlast``, ``til_tvalid``
     - 0, 32, 33, 34
   * - ``pkt_tready``
     - 35
   * - ``apb_paddr``, ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - 36, 48, 49, 50
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - 51, 83, 87
   * - ``til_tready``
     - 90
   * - ``pkt_tdata``, ``pkt_tuser``, ``pkt_tlast``, ``pkt_tvalid``
     - 91, 123, 124, 125
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - 126, 158, 159
   * - ``irq_error``, ``irq_event``
     - 160, 161

Downlink packet router
======================

The router is the third companion block, with its own top ``mlg_rtr_top``, which places ``mlg_rtr_core`` inside a P1500 test wrapper of its own. In the payload it sits between the packet sources and the radio. The detector's downlink, the compressor's packets and two more payload sources (housekeeping and a spare) come in on up to four inputs, and two outputs leave, the primary downlink transmitter and the mass-memory recorder. The router forwards whole CCSDS Space Packets unchanged, store and forward, and chooses each packet's outputs by its APID. No input's traffic, malformed packets or reconfiguration can change what another input gets, and no stored state is trusted after an upset.

This part specifies what can be seen at the router's ports and registers. The router shares no state with the detector or the compressor.

Router build parameters
-----------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Meaning
   * - ``RTR_INPUTS``
     - 1 to 4
     - 4
     - Packet inputs
   * - ``RTR_OUTPUTS``
     - 1 or 2
     - 2
     - Packet outputs
   * - ``RTR_RING_ADDR_W``
     - 8 or 9
     - 9
     - Ring depth per input, 256 or 512 ring words of two packet words

Two builds are shipped: the default build (four inputs, two outputs, 512-word rings) and the small build (two inputs, one output, 256-word rings). In what follows, N is ``RTR_INPUTS``, M is ``RTR_OUTPUTS``, i is an input and o an output.

Router ports
------------

All functional ports are synchronous to ``clk``. The streams are AXI4-Stream with the same framing as the detector's ``tlm_*`` and the compressor's ``pkt_*`` ports, so both connect to router inputs directly.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion, release synchronized in ``mlg_rtr_top``
   * - ``rin_tdata``
     - in
     - 32 N
     - Input i in bits 32 i + 31 to 32 i, byte 0 of a word in bits 31:24
   * - ``rin_tuser``
     - in
     - N
     - Bit i high on the first word of a packet
   * - ``rin_tlast``
     - in
     - N
     - Bit i high on the last word of a packet
   * - ``rin_tvalid``, ``rin_tready``
     - in, out
     - N, N
     - Input handshakes
   * - ``rout_tdata``
     - out
     - 32 M
     - Output o in bits 32 o + 31 to 32 o
   * - ``rout_tuser``
     - out
     - 2 M
     - Bit 2 o high on the first word of a packet, bit 2 o + 1 (poison) high on the last word of a poisoned packet
   * - ``rout_tlast``
     - out
     - M
     - Bit o high on the last word of a packet
   * - ``rout_tvalid``, ``rout_tready``
     - out, in
     - M, M
     - Output handshakes
   * - ``apb_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``apb_pstrb``
     - in
     - 4
     - APB4 write strobes, ignored
   * - ``apb_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``apb_prdata``
     - out
     - 32
     - APB4 read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``irq_error``, ``irq_event``
     - out
     - 1 each
     - Level interrupts, active high

``mlg_rtr_top`` adds the wrapper pins ``wrck``, ``wrstn``, ``wsi``, ``wso``, ``selectwir``, ``capturewr``, ``shiftwr`` and ``updatewr``.

Packets and input checks
------------------------

A packet is a whole number of 32-bit words. A word with the start flag (``rin_tuser``) begins a packet, and the packet's primary header sits in its first two words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:29
     - Version, must be 0
   * - 0
     - 28:27
     - Type and secondary header flag, not checked
   * - 0
     - 26:16
     - APID
   * - 0
     - 15:0
     - Sequence flags and count, not checked
   * - 1
     - 31:16
     - Packet data length D

A packet has L = (D + 7) / 4 words. It is well formed when D + 7 is a multiple of 4, 2 <= L <= MAX_WORDSi, ``rin_tlast`` is set on word L - 1 (counting from 0) and on no word before it, and no start flag arrives inside it. The router never changes a word, never truncates a packet and never sends part of one, except that a flush or a reset can cut a packet at an output (see Closing and flushing).

Input states
~~~~~~~~~~~~

Each input is in one of five states: disabled, waiting (for a start flag, silently), idle (between packets), in a packet, and discarding (up to the next ``rin_tlast`` or start flag). After reset it is disabled. Each accepted word is handled in the state that the input is in before the edge at which it is accepted, and with the register values before that edge.

* Disabled (bit i of IN_ENABLE clear): every word is accepted and discarded, with no count. The edge that sets the bit moves the input to waiting.
* Waiting: a word without the start flag is discarded with no count. A word with the start flag begins a packet.
* Idle: a word without the start flag is malformed (NO_START), and the input moves to waiting. A word with the start flag begins a packet.
* In a packet: a word with the start flag drops the open packet (CUT) and begins a new packet. Any other word is checked as below.
* Discarding: a word with the start flag begins a packet. Any other word is discarded with no count, and a word with ``rin_tlast`` moves the input to idle.

A packet's words are checked in the order they arrive, and the first rule that applies decides:

.. list-table::
   :header-rows: 1

   * - Word
     - Rule
     - Drop kind
   * - 0
     - Version not 0
     - VERSION
   * - 0
     - APID 2047 (an idle packet)
     - IDLE
   * - 0
     - ``rin_tlast`` set
     - EARLY_LAST
   * - 1
     - D + 7 not a multiple of 4, or L < 2, or L > MAX_WORDSi
     - LENGTH
   * - 1
     - The lowest matching valid route entry does not permit this input
     - UNPERMITTED
   * - 1
     - The destination, after masking with OUT_ENABLE's width, is empty
     - UNROUTED
   * - 1 to L - 2
     - ``rin_tlast`` set
     - EARLY_LAST
   * - L - 1
     - ``rin_tlast`` clear
     - MISSING_LAST

A dropped packet counts once in its DROP counter of input i. NO_START, CUT, VERSION, LENGTH, EARLY_LAST and MISSING_LAST set the MALFORMED error cause, UNPERMITTED and UNROUTED set the UNROUTED cause, and IDLE sets no cause. After a NO_START drop the input is waiting. After any other drop at a word with ``rin_tlast`` the input is idle. After a drop at any other word, except CUT and NO_START, it discards. A CUT drop is counted in the cycle of the start flag, and the new packet is checked from its word 0. A dropped packet takes no queue entry, and the ring words it used are written again by the next packet.

A well formed packet ends at its word L - 1 and is queued for its destinations (see Routing), increments PACKETS_INi and adds L to WORDS_INi, and leaves the input idle.

The edge that clears bit i of IN_ENABLE drops a packet that is open at input i (its last word not accepted), counts it in DROP_DISABLED without an error cause, and moves the input to disabled. A packet whose last word was accepted before that edge, or at it, is queued and sent as usual, and so are the packets already queued. Setting the bit again takes effect at the next start flag, and the words before it are not counted.

Routing
-------

The route table has 16 entries. Entry n holds VALID, an 11-bit APID value A_n, an 11-bit APID mask K_n, a permitted-input mask P_n (bit i for input i) and a destination mask T_n (bit o for output o). Entry n matches a packet whose APID is a when it is valid and (a AND K_n) = (A_n AND K_n), so a mask of all ones matches one APID and a mask of zero matches every APID.

A packet's destinations are decided once, from the APID in its word 0 and the table and DEFAULT_ROUTE as they are in the cycle after the edge at which word 0 is accepted. So a write to the table that takes effect at edge e applies to every packet whose word 0 is accepted at edge e or later, and never to a packet already open.

* The lowest-numbered matching entry decides. When its bit i of P_n is clear, the packet is dropped as UNPERMITTED, and neither a later entry nor the default route is tried. Otherwise the destination is T_n.
* Only when no valid entry matches is the destination DEFAULT_ROUTEi.
* Destination bits of outputs that the build does not have are ignored. An empty destination drops the packet as UNROUTED.
* A destination of both outputs sends the packet to both (multicast), from the one copy in the input's ring.

The permitted-input mask lets software stop a failing source from sending under another source's APIDs, and the default route cannot reopen that path, because it serves only APIDs that no valid entry matches. For example, with entry 3 = (APID 0x123, mask 0x7FF, inputs 0001, outputs 01) and DEFAULT_ROUTE2 = output 1, a packet with APID 0x123 on input 2 is dropped as UNPERMITTED.

Admission, ring and queue
-------------------------

Each input has its own ring of 2^``RTR_RING_ADDR_W`` ring words and its own packet queue of 16 entries. A ring word holds two packet words: packet word 2 w of a packet in bits 31:0 of its ring word w and packet word 2 w + 1 in bits 63:32, with 8 check bits of the SECDED code (see SECDED code, with 64 data bits) in bits 71:64. A packet starts at a ring word boundary, an odd last word shares its ring word with 32 zero bits, and a packet of L words takes ceil(L / 2) ring words. Bits 31:0 sit in one 32-bit two-port macro, bits 63:32 in another and the check bits in an 8-bit one, all at the same address.

Between packets, ``rin_tready`` of input i is high only while the ring has at least ceil(MAX_WORDSi / 2) free ring words and the queue has an entry that is neither valid nor reserved. Inside a packet it is always high, so it falls only before a packet's first word. In the disabled state it is high. Room is taken at word 0: the packet reserves a queue entry and ceil(MAX_WORDSi / 2) ring words. Both reservations are taken at the first word, because a short packet ends before its entry is written, and the next first word can follow in the next cycle. A packet that ends well gives back the ring words it did not use and its entry becomes valid. A dropped packet gives back its entry and all its ring words. Room that is given back shows at ``rin_tready`` within four cycles. Admission depends only on the input's own ring, queue and registers, so no other input can stall it.

Because admission keeps ceil(MAX_WORDSi / 2) ring words free for the next packet, input i can hold at most 2 (2^``RTR_RING_ADDR_W`` - ceil(MAX_WORDSi / 2)) packet words waiting before ``rin_tready`` falls. At the reset MAX_WORDS of 256 this is 768 words in the default build and 256 words in the small build. A source that must never be stalled needs its backlog to stay within this limit while it waits for its turns, which can take up to the service bound given below. Software can raise the limit by setting MAX_WORDSi to the longest packet that the source sends (in the small build, MAX_WORDS of 128 gives 384 words and 64 gives 448 words).

A valid entry holds the packet's ring start, L, its destination mask, a poisoned flag and one done bit per output. A done bit is set when the entry is written if the output is not a destination or is closed, when the output accepts the packet's last word or a flush finds that word at its port, or when the output abandons or sweeps the packet (see Closing and flushing). An entry leaves the queue, and its ring words become free, when it is the oldest valid entry and every done bit is set. At most one entry per input leaves per cycle.

Outputs
-------

Each output sends whole packets, one word per cycle while ``rout_tready`` is high, with ``rout_tuser`` bit 2 o on the first word and ``rout_tlast`` on word L - 1. Once a packet's first word is valid, ``rout_tvalid`` stays high until its last word is accepted, and packets of different inputs never interleave within an output. ``rout_tvalid`` never falls, and ``rout_tdata``, ``rout_tuser`` and ``rout_tlast`` never change, while ``rout_tvalid`` is high and ``rout_tready`` is low, also through a flush.

Output o reads the rings on every second cycle, and a read returns two packet words, so it can send one word per cycle from any ring without meeting the other output. The last read of an odd-length packet brings one word, so an output whose ``rout_tready`` stays high sends back-to-back packets of L words in at most L + (L mod 2) cycles each, for L of 4 or more, with no other gap.

Packets of one input leave each output in the order in which they ended at the input, each exactly once, unless a flush or a closed output releases them unsent. Between inputs, each output chooses by deficit round robin:

* The inputs take turns in increasing order of i, wrapping from N - 1 to 0. Only an input with a packet waiting for this output takes a turn.
* At the start of its turn, input i's deficit for output o grows by QUANTUMio words. The input then sends its waiting packets in order while the next one's L is no more than the deficit, and each sent packet takes L from the deficit.
* The turn ends when the input's next packet is longer than the deficit, and the input keeps what is left of its deficit for its next turn. The turn also ends when the input has no packet waiting for this output, and then its deficit is set to zero.

Over many turns a backlogged input therefore gets QUANTUMio words per turn at output o, whatever its packet lengths. A deficit never exceeds QUANTUMio + MAX_WORDSi - 1.

QUANTUMio is at least MAX_WORDSi (see Router registers), so every turn sends at least one packet. The next packet is chosen while the current one is sent.

A packet's first word is presented at most 10 cycles after the edge at which its last input word is accepted, when the output is open and sends nothing at that edge and no other input has a packet waiting for it.

Service bound. Let input i have a packet waiting for output o, let ``rout_tready`` stay high, and let every packet of the other inputs be destined for o. From the cycle in which input i's turn ends with a packet still waiting, or in which a packet for o reaches input i's queue while another input's turn runs, the packet's first word is presented within B_io cycles, where W_j = QUANTUMjo + MAX_WORDSj - 1 is the most that input j can send in one turn, M is the largest MAX_WORDS of all inputs, and

   B_io = 7 + 4 (M + M mod 2) + sum over j not i of (W_j + floor(W_j / 3)).

The floor term counts the idle cycle of each odd-length packet, 7 cycles cover the choice and the ring read, and the 4 (M + M mod 2) term covers up to four packets that the output has already taken when the wait begins (three being read and one chosen). An entry for the other output that a queue passes over adds at most 3 cycles to the wait. For example, with four inputs, MAX_WORDS = QUANTUM = 256 everywhere, B_io = 7 + 1,024 + 3 x (511 + 170) = 3,074 cycles.

Closing and flushing
--------------------

An output is closed while it is disabled (its bit of OUT_ENABLE clear) or flushing. Closed is a level. While output o is closed, every entry written gets its done bit o at once, and the entries already valid that o has not yet taken are marked done for o, one per cycle per input, oldest first. Every packet that has o among its destinations and is released by this, without being sent, counts in FLUSHEDo.

Clearing OUT_ENABLE's bit o closes the output at the edge at which the write takes effect. A packet that output o has begun to read from the ring is still sent whole (or flushed at the hold-off limit). These are the packet at the port and up to three after it, so which of the packets that wait near that edge are sent is free within that limit. A packet that the output had chosen but not begun to read is released unsent and counted in FLUSHEDo. Setting the bit again opens the output at the next packet boundary, and it then sends only packets that were written after it opened or not yet marked.

The hold-off count of output o counts the edges at which ``rout_tvalid`` is high and ``rout_tready`` is low, as the core sees them, and restarts at zero at every edge at which a word is accepted or ``rout_tvalid`` is low. While W_SAFE forces the handshakes it stops and keeps its value, so test mode never flushes. When it reaches HOLDOFFo (not zero), output o flushes:

* The word presented stays on the port unchanged until it is accepted, as AXI4-Stream requires.
* The packet being sent, the packets that the output has begun to read and a packet chosen but not begun are released for o without more words being sent, and each counts in FLUSHEDo. Every other packet waiting for o is released by the closed level as above. When the presented word is a packet's last word, that packet is not cut. It is marked done for o by the flush like the others, keeps its ``tlast``, counts in PACKETS_OUTo if the word is accepted, and does not count in FLUSHEDo.
* FLUSHESo counts and the FLUSH cause of output o is set.
* The output stays closed until the presented word is accepted, and then opens and resumes with the next packet that waits for it.

A flushed packet ends at the port without ``rout_tlast``, and the receiver drops it at the next start flag. A dead output therefore never holds a ring word, and a flush of one output never delays the other. Within 16 cycles after the limit is reached, every packet of every input that waits for a flushed output is marked done for it, and one that no other open output still has to send leaves its queue within 16 cycles more.

A receiver keeps a packet from a word with the start flag up to the word with ``tlast``. When a start flag arrives while a packet is open, it drops the open packet, which a flush or a reset cut, and keeps the new one. A packet whose last word has the poison bit may hold a wrong word, and the receiver discards it or passes it on marked.

Upsets
------

Every ring word is read through the SECDED decoder as its packet is sent. A single-bit error is corrected in what is sent, written back corrected on the ring's write port in a cycle that the input leaves free, and counted once in CORRECTED, also when both outputs read the word. A double-bit error is sent as stored, and the packet leaves with the poison bit on its last word on each output that sends it, and counts in POISONEDo there. Read slots that the outputs leave free walk the ring words of the valid entries of each input, oldest entry first and round again, and write back single errors, so a long hold-off cannot let single upsets pile up into double errors.

* A write-back is never issued to the address that the ring's read port reads in the same cycle, and a write-back of a word that the input has written again, or that has been released, since it was read, is dropped.
* A single error found while a write-back of the same word is pending, or landed too recently for the read to see it, is not counted again. Each ring can hold two write-backs pending. A single error found while both are taken is corrected in what is sent, but it is neither written back nor counted, and a later read counts it.
* The first reader or walk that finds a double error in a packet sets the entry's poisoned flag, and UNCORRECTABLE advances only then, so a packet counts there once however often it is read. A packet whose flag is set before its last word is presented is sent poisoned.

The control state is triple-modular redundant with a majority vote and refresh every cycle: each input's ring pointers, admission state and framing state, each queue entry's valid, start, length, destination, poisoned and done bits, the queue's indices and send pointers, the deficit counters and turns, each output's packet state (input, ring address, words left, flushing), the output buffer's pointers, and all configuration. Each output register (data, start, poison, last and valid) is TMR with the vote at the port, because it can hold one word for the whole hold-off. A flipped copy is outvoted and rewritten at the next edge, changes nothing that can be seen at the ports, and counts once in TMR_FIXES. Ring data is protected by SECDED only.

Router ordering models
----------------------

The release rule of the router's queues is checked by two more Murphi models in ``dv/model/murphi/`` (``make model``). Both run one input and both outputs, because the queues of different inputs share nothing but the outputs' time.

The message model (``rtr_queue_messages.m``) has a queue of three entries and a ring of four 72-bit words, with MAX_WORDS at two ring words, so the write pointer wraps every few packets. Its steps are the messages that the queue exchanges with the ingest, the outputs and the host: first word, good end, drop, a start flag inside a packet, send start, word accepted, disable, enable, hold-off flush and release. A message that the queue or an output does not expect in its present state is an error. The model checks that no ring word is written while an entry owns it and that no output reads a word of another packet, that each output starts the packets of the input in arrival order and at most once, that a receiver only sees a packet cut after a flush, and that valid and reserved entries fit the queue and the free word count matches the ring. It also checks that the input can always be admitted again once the host stops writing. It explores 3,307,200 states in about 215 s on one thread.

The pipeline model (``rtr_queue_pipeline.m``) runs admission, the end stage, the entry write, the sweeps and release cycle by cycle. A packet's last beat in cycle t reaches the end stage in t + 1, where its unused words (or all of them, for a drop) are given back, and its entry is written in t + 3. A host write or a flush in cycle c closes the output from c + 1. The sweep takes the head and the tail of the queue in that first closed cycle and marks one entry per cycle from the head, and the close level is taken in the cycle of each entry write. The queue has two entries and the ring five words, and packets are two or three words long, which is the smallest case in which a first word can meet a queue that its predecessors will fill. Output 0 never closes. Output 1 can be disabled and enabled in any cycle, flushed, or have its ready stuck low for good. The model checks that valid and reserved entries never exceed the queue, that no entry is released while an output sends it, and that the input can always be admitted again once the host stops writing, also with output 1 stuck. It explores 80,800 states in about 8 s.

Both models are cut down. An output's choice, ring reads, correction and buffer are folded into one state that may last any number of cycles, and a flush can come in any cycle of it, so neither the hold-off count nor a HOLDOFF of 0 is modelled. The next packet that an output chooses while the current one streams is left out, and so are upsets, the walk, deficit round robin, the route table and MAX_WORDS writes. In the message model a beat moves a whole ring word. The pipeline model has no start flag inside a packet and keeps no ring addresses, only the free word count.

In the router as built, an output's own send pointer does the sweep, one entry per cycle, so an output that opens again simply stops marking and sends the entries it has not passed, and the third rule below holds by construction. Each rule can be switched off in the models, and each gives a counterexample that the router testbench replays:

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Counterexample
   * - An entry written while its output is closed is done at once
     - Output 1 is disabled just before the entries of two packets for it are written. The sweep finds nothing, neither entry is ever released and the input stays out
   * - The entry is reserved at the first word
     - Three back-to-back two-word packets. The third is admitted before the first one's reservation is seen, and three packets need an entry in a queue of two
   * - An output enabled again opens only when its sweep ends
     - Output 1 is disabled and enabled in consecutive cycles. It chooses a packet that the sweep marks done in the same cycle, and the entry is released while it is sent
   * - The sweep passes over the packet on the port
     - Output 1 is disabled while it sends a packet. The entry is released before its last word is accepted, and its words can be overwritten
   * - A release moves a send pointer off the freed entry
     - A packet for output 1 only is released at the head while output 0's send pointer still points at it. The pointer is then behind the head, and the packets for output 0 behind it are never sent

Router registers
----------------

The APB4 port reaches 32-bit registers at word-aligned byte offsets in a 4 KB space. Unused offsets and unaligned addresses read as zero and ignore writes. PSTRB and PPROT are ignored. Every access takes exactly two cycles, with PREADY high in the first access-phase cycle. PREADY, PRDATA and PSLVERR come from flip-flops. A read returns the register as it was in the setup-phase cycle. A write takes effect at the edge that ends the access phase, unless it is refused: then PSLVERR is high with PREADY and nothing changes. Whether a write is refused is decided from the registers and the queue state in the setup-phase cycle. Reset and W_SAFE act on the APB port as in the detector, so the first access after ``rst_n`` rises completes at edge 4 at the earliest.

Access types: RW read and write, RO read only, W1C write one to clear, RC counter (32-bit, saturating at 0xFFFFFFFF, cleared only by core reset, writes ignored). TMR fields are held in three copies with a majority vote and refresh. Fields of inputs and outputs that the build does not have read as zero and ignore writes. Fields not listed read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0x4D4C4752
     - Block identifier
   * - 0x004
     - IN_ENABLE
     - 3:0
     - RW TMR
     - 0
     - Bit i enables input i (see Input states)
   * - 0x008
     - OUT_ENABLE
     - 1:0
     - RW TMR
     - 0
     - Bit o enables output o (see Closing and flushing)
   * - 0x00C
     - STATUS
     - 3:0, 9:8
     - RO
     - 0xF, 0x3 masked to the build
     - EMPTYi (bit i: input i has no packet open, no valid or reserved queue entry), CLOSEDo (bit 8 + o: output o is closed)
   * - 0x010 + 4 i
     - MAX_WORDSi
     - 8:0
     - RW TMR
     - 256
     - Largest packet accepted on input i, in words
   * - 0x020 + 4 o
     - HOLDOFFo
     - 23:0
     - RW TMR
     - 0
     - Hold-off limit of output o in cycles, 0 turns the flush off
   * - 0x028
     - DEFAULT_ROUTE
     - 7:0
     - RW TMR
     - 0
     - Bits 2 i + 1 and 2 i: destination mask of input i's packets whose APID no valid entry matches
   * - 0x02C
     - BUILD
     - 2:0, 5:4, 11:8
     - RO
     - build
     - ``RTR_INPUTS``, ``RTR_OUTPUTS``, ``RTR_RING_ADDR_W``
   * - 0x030
     - IRQ_ERR_STATUS
     - 5:0
     - W1C
     - 0
     - Error causes
   * - 0x034
     - IRQ_ERR_ENABLE
     - 5:0
     - RW TMR
     - 0
     - Error interrupt enables
   * - 0x038
     - IRQ_EVT_STATUS
     - 1:0
     - W1C
     - 0
     - Event causes
   * - 0x03C
     - IRQ_EVT_ENABLE
     - 1:0
     - RW TMR
     - 0
     - Event interrupt enables
   * - 0x040 + 8 i + 4 o
     - QUANTUMio
     - 11:0
     - RW TMR
     - 256
     - Deficit round robin quantum of input i at output o, in words
   * - 0x060
     - CORRECTED
     - 31:0
     - RC
     - 0
     - Ring words with a single-bit error, each counted once
   * - 0x064
     - UNCORRECTABLE
     - 31:0
     - RC
     - 0
     - Packets whose poisoned flag was set
   * - 0x068
     - TMR_FIXES
     - 31:0
     - RC
     - 0
     - TMR corrections, one per register and vote
   * - 0x100 + 8 n
     - ROUTE_MATCHn, n = 0 to 15
     - 10:0, 26:16, 31
     - RW TMR
     - 0
     - APID value A_n, APID mask K_n, VALID
   * - 0x104 + 8 n
     - ROUTE_DESTn, n = 0 to 15
     - 3:0, 9:8
     - RW TMR
     - 0
     - Permitted inputs P_n, destination outputs T_n
   * - 0x200 + 0x40 i
     - PACKETS_INi
     - 31:0
     - RC
     - 0
     - Well formed packets ended at input i
   * - 0x204 + 0x40 i
     - WORDS_INi
     - 31:0
     - RC
     - 0
     - Words of those packets
   * - 0x208 + 0x40 i + 4 k
     - DROP counters of input i, k = 0 to 9
     - 31:0
     - RC
     - 0
     - NO_START, CUT, VERSION, LENGTH, EARLY_LAST, MISSING_LAST, DISABLED, IDLE, UNROUTED, UNPERMITTED, in this order
   * - 0x300 + 0x20 o
     - PACKETS_OUTo
     - 31:0
     - RC
     - 0
     - Packets whose last word output o sent
   * - 0x304 + 0x20 o
     - WORDS_OUTo
     - 31:0
     - RC
     - 0
     - Words accepted at output o, those of cut packets included
   * - 0x308 + 0x20 o
     - FLUSHEDo
     - 31:0
     - RC
     - 0
     - Packets for output o released without being sent whole on it
   * - 0x30C + 0x20 o
     - POISONEDo
     - 31:0
     - RC
     - 0
     - Poisoned packets whose last word output o sent
   * - 0x310 + 0x20 o
     - FLUSHESo
     - 31:0
     - RC
     - 0
     - Hold-off flushes of output o

Refused writes:

* MAX_WORDSi is refused unless input i is disabled and EMPTYi is set, and unless 2 <= value <= 256 and the value is no more than QUANTUMio of every output o.
* QUANTUMio is refused when the value is below MAX_WORDSi.

The value checked is the field as it would be stored (bits 8:0 of the write data for MAX_WORDS, bits 11:0 for QUANTUM). Bits outside a field are ignored, so writing 0x1000 to a QUANTUM stores 0 and is refused.

Every other write is accepted. A route table entry, DEFAULT_ROUTE, QUANTUM and HOLDOFF may change under traffic. A route change applies from the next packet's word 0 as given in Routing, a QUANTUM change from the next turn of that input at that output, and a HOLDOFF change from the next edge, compared with the count as it stands, so a value at or below the count flushes at the next stalled edge.

The counters follow their events with a delay of at most four cycles. At the end of traffic, when every queue is empty and no output presents a word, for each input i and output o that the input's packets were routed to, PACKETS_OUTo counts plus FLUSHEDo counts cover every packet queued for o exactly once.

.. list-table:: Router interrupt causes
   :header-rows: 1

   * - Bit
     - Error cause (IRQ_ERR_STATUS), set by
   * - 0
     - MALFORMED: a drop of kind NO_START, CUT, VERSION, LENGTH, EARLY_LAST or MISSING_LAST
   * - 1
     - UNROUTED: a drop of kind UNROUTED or UNPERMITTED
   * - 2
     - CORRECTED: a ring word with a single-bit error counted
   * - 3
     - UNCORRECTABLE: a packet's poisoned flag set
   * - 4
     - TMR: a TMR copy corrected
   * - 5
     - POISONED: a poisoned packet's last word sent

.. list-table::
   :header-rows: 1

   * - Bit
     - Event cause (IRQ_EVT_STATUS), set by
   * - o
     - FLUSHo: output o flushed at its hold-off limit

A cause is set in the cycle after its event and stays set until software writes one to it. ``irq_error`` is high in every cycle in which any bit of IRQ_ERR_STATUS AND IRQ_ERR_ENABLE is set, and ``irq_event`` likewise. Both come from flip-flops and are low in reset.

Router reset
------------

``rst_n`` resets the whole router core and leaves its wrapper alone. The release is synchronized with two flip-flops in ``mlg_rtr_top``, exactly as in ``mlg_top``. While the core is in reset, every ``rin_tready``, every ``rout_tvalid``, ``apb_pready`` and both interrupts are low. At the edge at which the core leaves reset, every ``rin_tready`` becomes high (the inputs are disabled, so they discard), and APB accesses work as in the detector. A reset empties every ring and queue, clears every counter and sets every register to its reset value. A packet that was being sent is cut without ``rout_tlast``, and the next packet begins with its start flag. The rings need no clearing after reset, because a ring word is always written before it is read.

Router wrapper
--------------

The router's wrapper uses the detector's WIR, WBY, boundary cell and W_SAFE units, the same serial port, the same six instructions with the same opcodes, and the same rules for test instructions, W_SAFE and wrapper reset (see Test wrapper). W_SAFE drives every ``rin_tready``, every ``rout_tvalid`` and both interrupts to zero at the pins and drives the core's view of every ``rin_tvalid`` and ``rout_tready`` to zero, all on one ``clk`` edge. ``rout_tdata``, ``rout_tuser`` and ``rout_tlast`` are not forced. APB is held only between accesses, as in the detector.

The WBR has one cell on every functional bit of ``mlg_rtr_core``, in the port order of the Router ports table from ``wsi`` to ``wso``, inputs first, each bus from bit 0 upwards.  The default build has 308 cells (196 for inputs and 112 for outputs) and the small build 199 (125 and 74).

.. list-table::
   :header-rows: 1

   * - Port
     - First cell, default build
     - First cell, small build
   * - ``rin_tdata``, ``rin_tuser``, ``rin_tlast``, ``rin_tvalid``
     - 0, 128, 132, 136
     - 0, 64, 66, 68
   * - ``rout_tready``
     - 140
     - 70
   * - ``apb_paddr``, ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - 142, 154, 155, 156
     - 71, 83, 84, 85
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - 157, 189, 193
     - 86, 118, 122
   * - ``rin_tready``
     - 196
     - 125
   * - ``rout_tdata``, ``rout_tuser``, ``rout_tlast``, ``rout_tvalid``
     - 200, 264, 268, 270
     - 127, 159, 161, 162
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - 272, 304, 305
     - 163, 195, 196
   * - ``irq_error``, ``irq_event``
     - 306, 307
     - 197, 198
