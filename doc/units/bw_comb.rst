bw_comb
=======

The combination engine multiplies the aggregated rows of an interval by the layer's weight matrix. It takes a ready interval from ``bw_pipe``, loads the weights and bias into one half of its weight buffer, reduces each aggregated row to INT8 activations in the input stage, runs the activations through a 32 x 64 output-stationary systolic array and sends one accumulator beat per vertex and 64-wide output tile to ``bw_post``. Only INT8 layers and the joined array run through the unit. The BF16 arithmetic (count reciprocal, input lane and array of clusters) is built and tested as separate modules but is not yet connected, so a BF16 layer still runs through the INT8 path. Split mode is not built (see `Not built`_).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bw_comb.v``
     - interval table, job planner, weight halves and tags, array sequencer
   * - ``bw_comb_out.v``
     - readout timing of the array, sum and tile FIFOs, tile output
   * - ``bw_comb_fetch.v``
     - weight and bias loader: reads, reorder staging, row slicer
   * - ``bw_comb_input.v``
     - row reads from ``bw_pipe``, reduction to INT8, transposing activation buffer
   * - ``bw_comb_recip.v``
     - pipelined reciprocal ``floor(2^32 / n)`` for MEAN
   * - ``bw_comb_lane.v``
     - reduction of one element (MEAN scaling and aggregation requantization)
   * - ``bw_comb_array.v``
     - skew registers, four joined modules, row readout
   * - ``bw_comb_module.v``
     - one 16 x 32 module of processing elements
   * - ``bw_comb_pe.v``
     - one processing element
   * - ``bw_comb_frecip.v``
     - pipelined binary32 reciprocal ``fp32(1/n)`` for BF16 MEAN
   * - ``bw_comb_fmul.v``
     - binary32 multiplier with round to nearest even
   * - ``bw_comb_flane.v``
     - BF16 reduction of one element (MEAN scaling, rounding to BF16)
   * - ``bw_comb_farray.v``
     - BF16 array of 16 x 32 clusters, skew registers, row readout
   * - ``bw_comb_cluster.v``
     - one cluster of 2 x 2 BF16 accumulators sharing one binary32 adder

Intervals and jobs
------------------

``bw_comb`` holds at most two intervals, one per ``bw_pipe`` half, in a table that is walked in arrival order by three independent pointers: the job planner, the input stage and the array sequencer. An entry is freed when the array has finished it and its half has been released.

The planner cuts each interval into jobs. A weight half holds 4,096 words of 64 bytes, one word per input row and tile, and the planner gives each pass a power-of-two number of tiles that fits (table below). When all ``ceil(flen_out / 64)`` tiles fit one pass, an interval is one job covering every group of 32 vertices and every tile. Otherwise the output tiles are split into passes and every group becomes one job per pass. Because the budget is a power of two, some matrices that would fit a half are streamed (for example 300 x 600, which needs 3,000 words).

.. list-table::
   :header-rows: 1

   * - ``flen_in``
     - Tiles per pass
     - Passes for ``flen_out`` = 1,024
   * - 1 to 256
     - 16
     - 1
   * - 257 to 512
     - 8
     - 2
   * - 513 to 1,024
     - 4
     - 4

Each weight half has a tag (valid, context, ``LAYER_SEQ``, pass) and a count of queued jobs that use it. A job whose tag matches a half uses that half without loading. Otherwise the half not chosen by the previous job is loaded once no queued job uses it. Because of that rule, the next interval's weights are loaded into the other half while the current interval computes, a later interval of the same layer reuses its half, and a matrix of exactly two passes keeps one pass in each half. A matrix of three or more passes is reloaded for every group of 32 vertices.

Weight loading
--------------

The loader first reads the bias (``4 * flen_out`` bytes at ``bias``), then the weights. A whole matrix is one contiguous span of ``flen_in * flen_out`` bytes at ``w``. A pass of a larger matrix is one span per input row ``k``, from ``w + flen_out * k + 64 * first_tile``. Every span is read in beats of 64 bytes, with two-beat reads on 128-byte boundaries and one-beat reads elsewhere, through lane ``BW_RD_COMB`` in the weights window.

A read tag holds a 6-bit staging slot and a 4-bit generation. Beats land out of order in 64 slots, one slot RAM per port, and are drained in order. The generation changes when a load ends or is cancelled, so that a late beat of an older load is ignored. The bias beats are written straight into the bias RAMs. The weight beats pass a four-beat queue into the row slicer, which cuts 64-byte words of one input row and one tile (``W[k][64t .. 64t + 63]``, lanes past ``flen_out`` zero) out of a two-beat window with a byte shifter. Word ``t * flen_in + k`` of the half receives tile ``t`` of row ``k``.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Size
     - Wrapper
   * - weight halves
     - 2 x 4,096 words x 512 bits (2 x 256 KB)
     - ``bw_ram_sp``
   * - bias
     - 4 x 32 words x 512 bits (16 tiles per half)
     - ``bw_ram_1r1w``
   * - reorder staging
     - 2 x 64 beats x 512 bits
     - ``bw_ram_1r1w``

Input stage
-----------

For each group of up to 32 vertices the input stage reads 32 elements of one row per request (``m_cr_group`` is the block of 32 elements), block by block and vertex by vertex within a block, with at most 32 requests outstanding. An answer enters a 33-stage reciprocal divider with its count, while its data waits in a 64-entry delay RAM for the reciprocal. The 32 lanes then apply the interface specification exactly.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - four 16 x 17 partial products of ``acc * recip(n)``
   * - 2, 3
     - sum of the partial products (65 bits)
   * - 4
     - MEAN: round away from zero by 17 bits, zero when ``n`` is 0; otherwise ``a = acc``
   * - 5
     - three 16 x 16 partial products of ``a * agg_mult``
   * - 6, 7
     - sum of the partial products (65 bits)
   * - 8
     - add the rounding step of ``agg_shift``
   * - 9
     - arithmetic shift and saturation to 8 bits

The activation buffer holds two groups (slots) of 32 vertices by 1,024 elements in 32 byte-wide banks. Element ``(v, k)`` of a slot is placed in bank ``(v + k) mod 32`` at address ``k``, so that the write of one row block and the read of one column ``k`` both touch every bank once. The write rotates the row by ``v`` and the read rotates the column back by ``k``. A slot becomes ready when every request of its group has been issued and written. The half is released on ``m_release_*`` after the answer to the interval's last read has arrived.

Array
-----

The array is four ``bw_comb_module`` instances of 16 rows by 32 columns, joined as 32 x 64. Activations of row ``v`` enter at the left edge delayed by ``v`` cycles and pass right, and weights of column ``j`` enter at the top delayed by ``j`` cycles and pass down. Each processing element registers its operands, then the 8 x 8 product, then adds the product to its 32-bit accumulator, so the multiply and the add are in separate stages. A first flag restarts the accumulator and a last flag copies the finished sum into a result register, both travelling with the activation, so the next tile can start in the following cycle. Products are added in ascending ``k``.

For each group, the sequencer streams ``k = 0 .. flen_in - 1`` for each tile of the job and reads the activation column and the weight word in the same cycle. The activation and the weight reach the array edge two cycles after the issue. The result of row ``v`` is complete 68 cycles after the issue of its tile's last ``k`` plus ``v`` cycles, and is read 69 + ``v`` cycles after that issue through a two-step 32 to 1 row selector into a 64-row sum FIFO.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - the last ``k`` of two tiles are issued at least 66 cycles apart
     - a row's result register must not change before the row is read
   * - the last ``k`` of a tile waits for room for its rows in the sum FIFO
     - the readout cannot stall
   * - the last ``k`` of a tile waits for room in the four-entry tile FIFO
     - each tile's info and bias must be queued when its rows arrive

A tile therefore takes ``max(flen_in, 66)`` cycles. The readout of one tile overlaps the next tile. ``ceil(vertices / 32) * ceil(flen_out / 64) * max(flen_in, 66)`` cycles is the array time of an interval.

BF16 arithmetic
---------------

The BF16 modules follow the interface specification exactly, including the flush of subnormal inputs and results and the canonical NaN. They are not yet instantiated in ``bw_comb`` (see `Not built`_).

The reduction lane ``bw_comb_flane`` has the same nine-cycle latency as the INT8 lane, so it can share the delay RAM and the row metadata pipeline. ``bw_comb_frecip`` delivers ``fp32(1/n)`` 33 cycles after the count, as the integer divider does. It normalizes the count, finds 25 quotient bits of ``2^49`` over the normalized count with one bit per stage, rounds to nearest even and returns +0 for a count of 0.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - two 24 x 12 partial products of ``acc * fp32(1/n)``
   * - 2
     - sum of the partial products (48 bits)
   * - 3
     - normalize, round to nearest even, flush or saturate
   * - 4
     - MEAN: the product, +0 when ``n`` is 0; otherwise ``acc``
   * - 5
     - round to BF16 (nearest even, canonical NaN 0x7FC0, subnormal flushed)
   * - 6 to 9
     - delay to the INT8 latency

The BF16 array contains 16 x 32 clusters. A cluster holds the four accumulators of rows ``2r`` and ``2r + 1`` and columns ``2c`` and ``2c + 1``, and receives the two activations and two weights of one ``k`` as 32-bit pairs. In the four cycles after the operands arrive it sends one product per cycle into its ``bw_agg_float`` instance, in the order (row 0, col 0), (row 0, col 1), (row 1, col 0), (row 1, col 1). Each product is exact in binary32, and the add uses the accumulator written four cycles earlier, so every accumulator takes one term every four cycles in ascending ``k``. The first flag makes the adder pass the product, so the accumulation starts from the first product and not from +0. The product and the add are in separate stages.

Operands of a new ``k`` can enter at most once every four cycles. Cluster ``(r, c)`` takes them ``r + c + 1`` cycles after they reach the array edge, and its last result is written eight cycles later. Row ``v`` of a tile is therefore complete ``40 + v / 2`` cycles after the tile's last ``k`` reaches the edge (rounded down), well before the readout reads it. The next tile overwrites the first result of cluster row ``r`` ``r + 6`` cycles after its own last ``k`` reaches the edge, while row ``2r + 1`` of the current tile is read ``68 + 2r`` cycles after the current last ``k`` did. The last ``k`` of two BF16 tiles must therefore be issued at least 78 cycles apart, which the sequencer must round to 80 because BF16 ``k`` come every four cycles (66 for INT8). The rule limits only tiles with ``flen_in`` below 20. The unit test ``test_tiles`` of bench ``comb_farray`` runs back-to-back tiles of 20 and fails when tiles of 19 follow each other.

Tile output
-----------

Each beat on ``m_tile_*`` carries the interval's info, the vertex, the first column of the tile, 64 INT32 sums (lanes past ``flen_out`` zero) and the bias of those columns (lanes past ``flen_out`` zero). Beats leave per group of 32 vertices (starting at ``IV_BASE``), tile by tile, and by ascending vertex within a tile. ``m_tile_iv_last`` marks the last beat of the interval. ``bw_post`` relies on that order to find groups.

Kill
----

When ``ctx_kill`` of an interval's context is high, the entry is marked killed. The input stage stops issuing reads for it, waits for the answers already requested and then releases the half, because ``bw_pipe`` frees a combining half only on release. The loader cancels a load of that context and drops its beats by generation. The sequencer skips the jobs of the interval without issuing, one group per cycle. Tags of the context are invalidated, so that a reopened context never hits on weights of the old tenant. Beats of the context that were not yet offered on ``m_tile_*`` are dropped. A beat already offered is kept until taken. ``idle[c]`` is high when no interval entry, load, tag or tile in flight belongs to context ``c``.

Verification
------------

The unit bench ``dv/units/comb`` (bench ``comb_unit``, run by ``make test``) drives ``bw_comb`` with a model of ``bw_pipe`` (answers three cycles after a request), a weights window that answers reads out of order on both ports with random latency, and random backpressure on every ready. Expected beats come from the reference model's rounding functions and a NumPy matrix product. The bound checker ``dv/checkers/bw_comb_checker.sv`` checks the handshakes, the read rules, half ownership (taken free, read and released only while held) and weight-buffer ownership (the array reads only a half tagged for its own context, never in the same cycle as a load, and a load never targets a half in use).

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_smoke``
     - one small interval
   * - ``test_sizes``
     - ``flen_in`` 1, 17, 500, 602 and 1,024 with ``flen_out`` 1, 63, 65 and 128, 33 vertices each
   * - ``test_gcn_layer``
     - 128 x 128 with 1,024 vertices, 500 x 128 with 250 vertices
   * - ``test_mean``
     - MEAN with counts 0, 1, 2, 3, 7, 25 and 1,000
   * - ``test_preload``
     - two contexts: the second context's weights load while the first computes, and a third interval of the first layer loads nothing
   * - ``test_streamed``
     - 300 x 600 (two passes), 700 x 300 (two passes), 600 x 520 (three passes)
   * - ``test_kill``
     - kill in mid-interval: no new beat of the context, its half is released, it is idle within 1,500 cycles, and the other context's results are exact
   * - ``test_reset``
     - reset in mid-traffic and an interval offered in the first cycle after reset
   * - ``test_random``
     - eight intervals of random shape, context and reduction on a fixed seed, with a repeated layer and heavy backpressure

The BF16 modules have benches of their own, each run by ``make test`` on the simulator. Expected values come from the binary32 and BF16 functions of the reference model (``dv/model``). The bound checker ``dv/checkers/bw_comb_farray_checker.sv`` checks that operands enter the array and every cluster at most once every four cycles (a faster feed would mix the phases of two ``k``), that every row read returns a row two cycles later, and that no row is valid in reset.

.. list-table::
   :header-rows: 1

   * - Bench and test
     - What it covers
   * - ``comb_frecip`` ``test_recip``
     - ``fp32(1/n)`` for 3,000 counts from 1 to ``2^24 - 1``, powers of two included
   * - ``comb_fmul`` ``test_products``
     - 8,000 random, special, halfway and range-edge binary32 products
   * - ``comb_flane`` ``test_lane``
     - 6,000 elements with and without MEAN, counts of 0, NaN, infinities, subnormals and BF16 ties
   * - ``comb_farray`` ``test_tiles``
     - back-to-back tiles of ``flen_in`` 20, 33, 128 and 20, read at the INT8 readout times
   * - ``comb_farray`` ``test_gaps_specials``
     - gaps between ``k``, NaN, infinities, signed zeros and subnormal operands
   * - ``comb_farray`` ``test_reset``
     - reset in the middle of a tile and a new tile in the first cycle after reset, from a random initial state

Not built
---------

The following parts of the architecture are not built in this version, and no test covers them:

* BF16 layers. The arithmetic modules above are built and tested alone, but ``bw_comb`` does not use them, so a BF16 layer gives wrong results (the top-level tests ``test_bf16_gcn`` and ``test_bf16_max_specials`` stay known failures). To connect them, the input stage needs 16-bit activation banks and a lane select by format, the loader must slice BF16 rows as ``2 * flen_out`` bytes while still reading ``4 * flen_out`` bytes of bias, the sequencer must read two weight words per ``k`` (word ``2t * flen_in + k`` and word ``(2t + 1) * flen_in + k`` for tile ``t``), issue one ``k`` every four cycles and keep the 80-cycle rule, and the readout must select the BF16 array.
* Split mode. The four modules are always joined, so two contexts never use the array in the same cycle, although the tiles of the next interval follow the current ones without a gap.
* Chained layers (``mlp_next``). The work-unit info does not carry the chained descriptor, and no path returns the hidden rows from ``bw_post``, so the second layer cannot run. A chain runs as one plain layer and gives wrong results.

Known weaknesses:

* An interval's array time has a floor of 66 cycles per tile, so layers with ``flen_in`` below 66 run below peak.
* A matrix of three or more passes is reloaded for every group of 32 vertices, which costs ``flen_in * flen_out`` bytes of reads per group.
* The loader keeps at most 64 beats in flight. A load of 500 x 128 is 1,008 beats, so at a 170-cycle round trip it needs about 2,700 cycles by count (not measured). It is hidden only when the previous interval computes at least that long.
* The tile output sends one beat per cycle at most and keeps the 66-cycle rule per tile, so ``flen_in`` between 32 and 66 is limited by the array, not by ``bw_post``.
* The BF16 clusters are a second array beside the INT8 processing elements, with their own 16-bit operand links and multipliers, instead of a mode of the INT8 elements. This costs area that has not been measured.
* The cluster schedule relies on the four-cycle latency of ``bw_agg_float``, the BF16 lane of ``bw_agg``. If that latency changes, the accumulator write no longer meets the next term of the same accumulator, and bench ``comb_farray`` fails.
* The binary32 multiplier decides the flush after rounding with an unbounded exponent. The reference model rounds on the subnormal grid first, so the two can differ for an exact product within half a subnormal step below ``2^-126``. No test reaches that case.
* Timing at 425 MHz has not been checked by synthesis. The widest single-stage operations are the 65-bit adds of the input stage and the 1,024-bit byte shifter of the row slicer.
