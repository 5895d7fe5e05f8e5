Worked example of a tile code
-----------------------------

We follow one small tile through prediction, mapping, the choice of options and the packer. The tile is flat at 812 in rows 0 to 9, except for one spike of 830 at row 6, column 9. Rows 10 to 15 are a gentle ramp: row r holds 812 + 2(r - 9) + k / 4 at column k (integer division). The descriptor is channel 1, frame 0x2A7, tile row 12, tile column 33, score 9. All figures in this section were produced by the reference model of the compressor's verification environment.

Prediction and mapping
~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~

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
~~~~~~~~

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
~~~~~~~~~~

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
