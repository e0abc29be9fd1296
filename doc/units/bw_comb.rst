bw_comb
=======

The combination engine multiplies the aggregated rows of an interval by the layer's weight matrix. It takes a ready interval from ``bw_pipe``, loads the weights and bias into one half of its weight buffer, reduces each aggregated row to INT8 or BF16 activations in the input stage, runs the activations through an output-stationary systolic array and sends one accumulator beat per vertex and 64-wide output tile to ``bw_post``. Both formats run on one array of 32 x 64 INT8 processing elements: INT8 at 2,048 MACs per cycle, and BF16 at 512 MACs per cycle, where each 2 x 2 cluster of elements shares one binary32 adder and keeps its four binary32 sums in the elements' own registers. BF16 tile beats carry binary32. A chained layer is combined twice per interval, the second time over the hidden rows that ``bw_post`` writes back into the half.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``BW_PIPE_ELEMS`` (the array rows) is a power of two of at least 16, ``BW_TILE_OUT`` (the array columns) is twice ``BW_PIPE_ELEMS``, and ``BW_PIPE_ELEMS`` times two to the power ``BW_PIPE_GROUP_W`` is two to the power ``BW_VOFF_W`` (1,024), and a weight word of ``BW_DATA_W`` bits holds one INT8 or BF16 row of a tile (``BW_TILE_OUT`` 64 or 32 at 512 bits). Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

The engine has two sides, one per ``bw_pipe`` half. Each side has its own interval table, job planner, input stage with its own row-read lane, array sequencer and tile stream. Each side also has its own weight loader. The weight buffer and the arrays are shared. The array runs joined, as one 32 x 64 array under one side, or split into two pairs of 16 x 64, one per side, so that two contexts combine in the same cycles (see `Split mode`_). Each pair runs INT8 or BF16 on its own.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bw_comb.v``
     - two sides, array mode, operand and readout routing, idle report
   * - ``bw_comb_wbuf.v``
     - weight halves and bias with their tags, the half decisions of both planners, two loaders sharing the read port
   * - ``bw_comb_side.v``
     - one side: interval table, halves kept for a second pass, input stage, busy report
   * - ``bw_comb_plan.v``
     - job planner and job queue of one side
   * - ``bw_comb_seq.v``
     - array sequencer of one side: weight and activation reads, operand line-up, tile output, tiles in flight
   * - ``bw_comb_job.vh``
     - fields of a job and the planner states, shared by the planner, the sequencer and the weight buffer
   * - ``bw_comb_out.v``
     - readout timing of the array, sum and tile FIFOs, tile output
   * - ``bw_comb_fetch.v``
     - weight and bias loader: reads, reorder staging, row slicer
   * - ``bw_comb_input.v``
     - row reads from ``bw_pipe``, reduction to INT8 or BF16, transposing activation buffer
   * - ``bw_comb_recip.v``
     - pipelined reciprocal ``floor(2^32 / n)`` for MEAN
   * - ``bw_comb_lane.v``
     - reduction of one element (MEAN scaling and aggregation requantization)
   * - ``bw_comb_array.v``
     - skew registers, four modules joined or split in pairs, format of each pair, row readout of both pairs
   * - ``bw_comb_module.v``
     - one 16 x 32 module of processing elements and its 8 x 16 BF16 clusters
   * - ``bw_comb_pe.v``
     - one processing element, INT8 multiply-accumulate or BF16 operand hold and binary32 sum registers
   * - ``bw_comb_cluster.v``
     - term schedule of one 2 x 2 cluster and its shared binary32 adder
   * - ``bw_comb_frecip.v``
     - pipelined binary32 reciprocal ``fp32(1/n)`` for BF16 MEAN
   * - ``bw_comb_fmul.v``
     - binary32 multiplier with round to nearest even
   * - ``bw_comb_flane.v``
     - BF16 reduction of one element (MEAN scaling, rounding to BF16)

Intervals and jobs
------------------

Side ``h`` takes the intervals of ``bw_pipe`` half ``h`` and reads only that half. It holds at most two intervals in a table that is walked in arrival order by three independent pointers: the job planner, the input stage and the array sequencer. The second entry is used when the half is released and reopened while the side still combines the interval that was in it. An entry is freed when the array has finished it and its half has been released (or kept for the second pass of a chained layer, see `Chained layers`_). Every entry takes its fields from ``DESC``, or from ``DESC2`` in a second pass.

An interval can hold no rows. The planner of ``bw_cmd`` ends every hub piece but the last at the hub vertex, so an interval that opens and closes on such pieces arrives with ``END_VERTEX`` equal to ``IV_BASE``. Its aggregated row is still in the carry slot of ``bw_agg`` and belongs to the interval of the hub's last piece. A side marks such an entry dropped when it enters the table, in the same way as a killed entry (see `Kill`_): it loads no weights, reads no rows, sends no beat and releases its half at once, and its job covers one group. It is never kept for a second pass. Without this rule the 10-bit span of zero would be taken as 1,024 vertices, and the beats past the interval would make ``bw_post`` write bursts across a 1 KB boundary with ``wlast`` out of place.

The planner cuts each interval into jobs. A weight half holds 4,096 words of 64 bytes, one word per input row and 64 bytes of a weight row, and the planner gives each pass a power-of-two number of words per ``k`` that fits (table below). A 64-wide output tile is one word per ``k`` in INT8 and two in BF16 (``2 * flen_out`` bytes per row). When the whole row fits one pass, an interval is one job covering every group of 32 vertices and every tile. Otherwise the tiles are split into passes and every group becomes one job per pass. Because the budget is a power of two, some matrices that would fit a half are streamed (for example INT8 300 x 600, which needs 3,000 words).

.. list-table::
   :header-rows: 1

   * - ``flen_in``
     - Words per ``k`` and pass
     - INT8 passes for ``flen_out`` = 1,024
     - BF16 passes for ``flen_out`` = 1,024
   * - 1 to 256
     - 16
     - 1
     - 2
   * - 257 to 512
     - 8
     - 2
     - 4
   * - 513 to 1,024
     - 4
     - 4
     - 8

Each weight half has a tag (valid, context, ``LAYER_SEQ``, pass, first or second descriptor) and a count of queued jobs that use it. A job whose tag matches a half uses that half without loading. Otherwise a half that no job uses and no planner holds is loaded, and when both or neither are held, the half not chosen by the previous job. A planner waiting for a half that the other side holds turns to the other half when that one is free. When both planners wait on the same half, side 0 turns first, because two planners turning in the same cycle would swap halves together and never load. A planner whose matrix the other side is about to load, or is loading, waits for that load and then uses the same half, because two sides never run the same context at once. The two planners decide one at a time, side 0 first, and each side loads through a loader of its own, so that a short matrix of one side does not wait behind the passes of a long one on the other. Because of that rule, the next interval's weights are loaded into the other half while the current interval computes, a later interval of the same layer reuses its half, and a matrix of exactly two passes keeps one pass in each half. A matrix of three or more passes is reloaded for every group of 32 vertices.

An interval takes the array, joined or one pair of it, only through a job, and the planner queues a job only when its weights and bias are resident in a weight half. An interval whose context waits for its read bucket therefore never holds the array or a pair. It still holds its own side, because the planner, the input stage and the sequencer walk the side's entries in order. To keep another context's interval from queuing behind it, the side keeps the interval's ``bw_pipe`` half until the weights of its first job are resident, even when every row has been read. ``bw_pipe`` then places the next interval in the other half, which the other side combines meanwhile. A killed or empty entry releases its half without waiting for weights.

Weight loading
--------------

Each side has a loader (``u_wbuf.g_fetch[s].u_fetch``) that fills only the half its planner holds, so the two loaders never fill the same half. They share the read port of the unit, take turns when both have a request, and hold a request that is not yet taken. A loader offers a read only while ``rd_avail`` of its context, the free read beats that ``bw_marb`` reports, is at least 6, and while it is below 64 the loader waits 7 cycles after each read it issues. ``bw_marb`` holds a weight read while the context has fewer than 12 free beats, which it reports as 4, and the wait covers the cycles before an issued read shows in ``rd_avail``. A read-limited load therefore never waits in ``bw_mpu`` or ``bw_marb``, where it would stop the other loader's reads behind it in the shared lane. A loader tells its own beats apart by the loader number in the upper bits of the read tag. The loader first reads the bias (``4 * flen_out`` bytes at ``bias``, INT32 or binary32), then the weights. It works in bytes of a weight row, ``flen_out`` in INT8 and ``2 * flen_out`` in BF16. A whole matrix is one contiguous span of ``flen_in`` rows at ``w``. A pass of a larger matrix is one span per input row ``k``, from ``w + row_bytes * k + 64 * first_word``. Every span is read in beats of 64 bytes, with two-beat reads on 128-byte boundaries and one-beat reads elsewhere, through lane ``BW_RD_COMB`` in the weights window.

The weights of an interval can also load before the interval arrives. ``bw_cmd`` sends every interval open to ``bw_comb`` as well as to ``bw_pipe`` (``s_ivopen_*``). ``bw_comb`` notes the context in each ``bw_pipe`` half from its open to its release, and an open loads early only while the other half holds an interval of another context, where halves change hands at every interval and the half waits on the load. A context alone keeps the load at hand-off, so its input stage fills both activation slots while the weights arrive. The side of the opened half keeps the context, ``LAYER_SEQ`` and the layer fields of the newest such open. When the matrix fits one pass and is neither resident nor being loaded, the side's loader is idle, its planner is not waiting for a load and neither planner is deciding, the side loads it into a half that no job uses, no planner holds and no other early load keeps. The tag is set as for a planner's load (pass 0, first descriptor), so the interval's planner later finds its matrix resident and the interval releases its ``bw_pipe`` half as soon as its rows are read. The half stays kept for that side until its planner decides on a job of that context, the context is killed or the load is cancelled. A planner prefers a half that is not kept and takes a kept half when no other is free. A planner whose matrix is under an early load waits for that load instead of loading a second copy. A side's planner that needs its loader cancels the side's early load, and so does a planner of either side that waits for the half being loaded, so that an early load of a read-limited context never holds up an older job. No early load starts while either side has a streamed group under way or about to start. The idle report names a busy loader's context from the tag of the half it fills.

A read tag holds a 6-bit staging slot and a 4-bit generation. Beats land out of order in 64 slots, one slot RAM per port, and are drained in order. The generation changes when a load ends or is cancelled, so that a late beat of an older load is ignored. The bias beats are written straight into the bias RAMs. The weight beats pass a four-beat queue into the row slicer, which cuts 64-byte words of one input row out of a two-beat window with a byte shifter (bytes past the row zero). Word ``t * flen_in + k`` of the half receives bytes ``64t .. 64t + 63`` of row ``k`` of the pass. A BF16 tile ``t`` therefore lies in words ``2t * flen_in + k`` (columns ``64t .. 64t + 31``) and ``(2t + 1) * flen_in + k``.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Size
     - Wrapper
   * - weight halves
     - 2 x 4,096 words x 512 bits (2 x 256 KB)
     - ``bw_ram_sp``
   * - bias
     - 2 halves x 4 x 16 words x 512 bits (16 tiles per half)
     - ``bw_ram_1r1w``
   * - reorder staging
     - 2 loaders x 2 x 64 beats x 512 bits
     - ``bw_ram_1r1w``

Input stage
-----------

For each group of up to 32 vertices the input stage reads two blocks of 32 elements of one row per request in INT8 and one in BF16 (``m_cr_group`` is the block of 32 elements, and ``bw_pipe`` answers with it on ``m_cr_data`` and with the next block on ``m_cr_data_upper``, zero past the row; ``m_cr_hidden`` selects the hidden rows in a second pass), one request per block pair or block and vertex by vertex within it, the last odd block of an INT8 row alone, with at most 32 requests outstanding. An answer enters the 33-stage integer and binary32 reciprocal dividers with its count, while its data waits in a 64-entry delay RAM for the reciprocals. The reciprocals are registered once more, in four copies that each feed eight lanes, to cut their fan-out to the lane products, so the data waits 34 cycles. The 64 INT8 lanes (32 for each block of a pair) and the 32 BF16 lanes then apply the interface specification exactly, and the interval's format selects the result. The INT8 lane works as follows (the BF16 lane is described under `BF16 arithmetic`_).

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - eight 16 x 8 (or 9) partial products of ``acc * recip(n)``
   * - 2
     - four 16 x 16 (or 17) partial products
   * - 3
     - sum from bit 32 up (34 bits) and sum of bits 16 to 31 with the rounding step (18 bits)
   * - 4
     - MEAN: carry of the low sum into the high one, zero when ``n`` is 0; otherwise ``a = acc``
   * - 5
     - six 16 x 8 partial products of ``a * agg_mult``
   * - 6
     - three 16 x 16 partial products
   * - 7
     - sum of the low and middle products (33 bits)
   * - 8
     - sum with the high product (65-bit result)
   * - 9
     - shift of twice the value by ``agg_shift``, rounding step (10 bits) and saturation to 8 bits

No add in the lane is wider than 34 bits and no product wider than 16 x 9 bits, because a 16 x 16 product and its carry chain fill a whole cycle at the slow corner. The rounding of MEAN needs only the carry into bit 16: adding ``2^16`` and taking one off a negative product borrows out of the low 16 bits only when they are all zero. The last stage shifts ``2 * x`` right by ``agg_shift`` and keeps the bit below the result, so rounding half away from zero is that bit plus one, less one for a negative ``x`` whose shifted-out bits are zero.

In a second pass the lanes get ``agg_mult`` 1, ``agg_shift`` 0 and no MEAN, so a hidden INT8 value or a hidden BF16 value (binary32 with the low 16 bits zero) passes unchanged.

The activation buffer has two sets of 32 banks of 1,024 words of 16 bits (INT8 activations use the low byte). It holds two groups (slots) of 32 vertices by 1,024 elements. Even blocks of 32 elements are placed in set 0 and odd blocks in set 1, so both blocks of an INT8 read are written in one cycle. Element ``(v, k)`` of slot ``s`` is placed in bank ``(v + k) mod 32`` of set ``floor(k / 32) mod 2`` at address ``512s + 32 * floor(k / 64) + (k mod 32)``, so that the write of one row block and the read of one column ``k`` both touch every bank of a set once. The write rotates the row by ``v`` and the read rotates the column back by ``k``. A slot becomes ready when every request of its group has been issued and written.

The two slots are filled in turn, and the slot of group ``g + 2`` is that of group ``g``. The input stage refills it while that group is still in the array, from the start of the group's last sweep, which is the last tile of its last pass (the lower half of that tile in split mode). The sequencer reports on ``slot_drained`` how many columns of the slot the last sweep has issued. A row read while the slot still holds the group before waits in a park queue of 64 rows until that count passes ``32b + 31`` for the highest block ``b`` it writes, and rows leave the queue in order. Requests are held so that at most 64 rows are requested and not yet written, so the queue never overflows. The sweep never returns to a column it has passed, so a write never meets a column that is still to be read. The final read of a group waits until the sequencer has left the slot, so that a group is complete only in a slot that no longer holds the group before, which can be longer than the new one. A slot is refilled only in the last sweep, so the sequencer never waits on a slot it is already reading, and a streamed group keeps its slot through every pass.

The half is released on ``m_release_*`` once the answer to the interval's last read has arrived and the weights of the interval's first job are resident, except after the first pass of a chained layer. After an early load (see `Weight loading`_) the weights are usually resident when the interval arrives.

Array
-----

The array is four ``bw_comb_module`` instances of 16 rows by 32 columns, joined as 32 x 64. Activations of row ``v`` enter at the left edge delayed by ``v`` cycles and pass right, and weights of column ``j`` enter at the top delayed by ``j`` cycles and pass down. Each processing element registers its operands, then the 8 x 8 product, then adds the product to its 32-bit accumulator, so the multiply and the add are in separate stages. A first flag restarts the accumulator and a last flag copies the finished sum into a result register, both travelling with the activation, so the next tile can start in the following cycle. Products are added in ascending ``k``.

For each group, the sequencer streams ``k = 0 .. flen_in - 1`` for each tile of the job and reads the activation column and the weight word in the same cycle. The activation and the weight reach the array edge two cycles after the issue. The result of row ``v`` is complete 68 cycles after the issue of its tile's last ``k`` plus ``v`` cycles, and is read 69 + ``v`` cycles after that issue through a two-step 32 to 1 row selector into a 96-row sum FIFO.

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

A tile therefore takes ``max(flen_in, 66)`` cycles. The readout of one tile overlaps the next tile. A tile also starts only when the sum FIFO has room for its 32 rows (see `Split mode`_), and that sets the depth of the FIFO. Take INT8 66 x 128, where a tile's last ``k`` is issued every 66 cycles at the required rate. When tile ``n + 1`` starts, one cycle after the last ``k`` of tile ``n``, the rows of tile ``n`` are not yet read out, and those of tile ``n - 1``, whose last ``k`` was 66 cycles earlier, are read out only from 3 to 34 cycles later (69 + ``v`` cycles after that ``k``). Both tiles therefore hold 64 rows of room at that start. With 64 rows the start had to wait for tile ``n - 1`` to leave, so a tile took about 100 cycles and a group of two tiles about 169 (measured at the top level) against 132. The FIFO holds 96 rows, three tiles, which leaves room for 32 at every start while ``bw_post`` takes one beat per cycle. BF16 tiles of 68 cycles (``flen_in`` 17) are read out 76 cycles after their last ``k`` and need the same depth. ``ceil(vertices / 32) * ceil(flen_out / 64) * max(flen_in, 66)`` cycles, plus three state cycles of the sequencer per job, is the array time of an INT8 interval. In BF16 a ``k`` is issued every four cycles (see `BF16 clusters`_), so a tile takes ``max(4 * flen_in, 66)`` cycles.

.. list-table::
   :header-rows: 1

   * - Rate (bench ``comb_bf16``, ``make bench-comb_bf16``)
     - Required
     - Measured
   * - INT8 500 x 128, 256 vertices, weights loaded (``test_rate_int8``)
     - 31.25 cycles per vertex (2,048 MACs per cycle)
     - 31.26 cycles per vertex (2,047 MACs per cycle)
   * - INT8 128 x 128, 256 vertices (``test_rate_int8_short``)
     - 8 cycles per vertex (2,048 MACs per cycle)
     - 8.01 cycles per vertex (2,046 MACs per cycle)
   * - BF16 128 x 128, 128 vertices (``test_rate_bf16``)
     - 32 cycles per vertex (512 MACs per cycle)
     - 32.01 cycles per vertex (512 MACs per cycle)
   * - INT8 66 x 128, 128 vertices (``test_rate_int8_66``)
     - 4.125 cycles per vertex (2,048 MACs per cycle)
     - 4.14 cycles per vertex (2,040 MACs per cycle)
   * - INT8 80 x 128, 128 vertices (``test_rate_int8_80``)
     - 5 cycles per vertex (2,048 MACs per cycle)
     - 5.02 cycles per vertex (2,042 MACs per cycle)
   * - INT8 256 x 64, 128 vertices (``test_rate_int8_256_64``)
     - 8 cycles per vertex (2,048 MACs per cycle)
     - 8.02 cycles per vertex (2,044 MACs per cycle)
   * - BF16 17 x 128, 128 vertices (``test_rate_bf16_17``)
     - 4.25 cycles per vertex (512 MACs per cycle)
     - 4.26 cycles per vertex (511 MACs per cycle)
   * - BF16 24 x 128, 128 vertices (``test_rate_bf16_24``)
     - 6 cycles per vertex (512 MACs per cycle)
     - 6.01 cycles per vertex (511 MACs per cycle)

Each figure is the time between the last beats of two intervals of one layer, the second with its weights already loaded, without backpressure. The two intervals are placed in different halves, so they run on different sides. When the slot of the next group of a job is ready, the sequencer issues its first ``k`` in the cycle after the last ``k`` of the group before, and a new job costs three state cycles (end, idle and group). The tests fail above the peak plus four cycles per group of 32 vertices and a margin of 0.1 cycles per vertex.

Short tiles
~~~~~~~~~~~

The input stage reads two blocks of 32 elements per cycle in INT8 and one in BF16 through its lane of ``bw_pipe``, so a group of 32 vertices takes ``32 * ceil(flen_in / 64)`` read cycles in INT8 and ``32 * ceil(flen_in / 32)`` in BF16, and the input stage spends one more state cycle between two groups. A row reaches its slot 47 cycles after its read: 3 cycles of ``bw_pipe``, the 34 cycles of the reciprocal delay, the 9 lane stages and the bank write register. A side keeps the rate when two conditions hold:

* The read cycles of a group are no more than its array cycles, ``ceil(flen_out / 64) * max(flen_in, 66)`` in INT8 and ``ceil(flen_out / 64) * max(4 * flen_in, 66)`` in BF16.
* Every slot is ready before the sequencer reaches it.

Both conditions hold at every row length. In INT8 with one output tile per group the array time is ``max(flen_in, 66)`` and the reads take ``32 * ceil(flen_in / 64)`` cycles: 32 at 64 elements, 64 at 66, 96 at 130 and 128 at 200. A BF16 group has at least ``4 * flen_in`` array cycles for ``32 * ceil(flen_in / 32)`` read cycles. The refill of group ``g + 2`` starts with the last sweep of group ``g``, so its reads and the 47-cycle path overlap that sweep, and only its final row waits until the sweep has left the slot. The group is then ready about 48 cycles later, within the array time of group ``g + 1``, which is at least 66 cycles.

.. list-table::
   :header-rows: 1

   * - Shape
     - Cycles per tile
     - Tiles per group
     - Array cycles per group
     - Blocks per vertex
     - Read cycles per group
     - Limit, cycles per vertex
   * - INT8 66 x 128
     - 66
     - 2
     - 132
     - 3
     - 96
     - 4.125 (array)
   * - INT8 67 x 128
     - 67
     - 2
     - 134
     - 3
     - 96
     - 4.19 (array)
   * - INT8 80 x 128
     - 80
     - 2
     - 160
     - 3
     - 96
     - 5 (array)
   * - INT8 96 x 128
     - 96
     - 2
     - 192
     - 3
     - 96
     - 6 (array)
   * - INT8 64 x 64
     - 66
     - 1
     - 66
     - 2
     - 64
     - 2.06 (array)
   * - INT8 66 x 64
     - 66
     - 1
     - 66
     - 3
     - 96
     - 3 (reads, 2.06 required)
   * - INT8 130 x 64
     - 130
     - 1
     - 130
     - 5
     - 160
     - 5 (reads, 4.06 required)
   * - INT8 200 x 64
     - 200
     - 1
     - 200
     - 7
     - 224
     - 7 (reads, 6.25 required)
   * - INT8 256 x 64
     - 256
     - 1
     - 256
     - 8
     - 256
     - 8 (array)
   * - INT8 300 x 64
     - 300
     - 1
     - 300
     - 10
     - 320
     - 10 (reads, 9.375 required)
   * - BF16 17 x 64
     - 68
     - 1
     - 68
     - 1
     - 32
     - 2.125 (array)
   * - BF16 17 x 128
     - 68
     - 2
     - 136
     - 1
     - 32
     - 4.25 (array)

Bench ``top_comb_rate`` (``make bench-top_comb_rate``) runs one layer of 384 vertices with self loops only on a fixed 40-cycle memory and times the output rows 96 to 287 at the write address channel. A test fails when they are spaced more than 1% above the required rate. The bench also logs the spacing of the same rows on ``m_tile_*``, where ``bw_comb`` hands them to ``bw_post``, which tells the engine from the output writes. Figures are cycles per vertex.

.. list-table::
   :header-rows: 1

   * - Test
     - Required
     - Output rows
     - Tile stream
   * - ``test_rate_int8_66_to_128``
     - 4.125
     - 4.12
     - 4.12
   * - ``test_rate_int8_67_to_128``
     - 4.19
     - 4.19
     - 4.19
   * - ``test_rate_int8_80_to_128``
     - 5
     - 5.00
     - 5.00
   * - ``test_rate_int8_96_to_128``
     - 6
     - 6.00
     - 6.00
   * - ``test_rate_int8_64_to_64``
     - 2.06
     - 2.27 (fails)
     - 2.27
   * - ``test_rate_int8_66_to_64``
     - 2.06
     - 3.03 (fails)
     - 3.03
   * - ``test_rate_int8_130_to_64``
     - 4.06
     - 4.93 (fails)
     - 4.93
   * - ``test_rate_int8_200_to_64``
     - 6.25
     - 6.54 (fails)
     - 6.54
   * - ``test_rate_int8_256_to_64``
     - 8
     - 8.00
     - 8.00
   * - ``test_rate_int8_300_to_64``
     - 9.375
     - 9.38
     - 9.38
   * - ``test_rate_bf16_17_to_64``
     - 2.125
     - 2.28 (fails)
     - 2.28
   * - ``test_rate_bf16_17_to_128``
     - 4.25
     - 4.25
     - 4.25
   * - ``test_rate_bf16_24_to_128``
     - 6
     - 6.00
     - 6.00

The BF16 layers of 17 elements need two write beats per row at 64 outputs and four at 128, close to one beat per cycle, so BF16 17 to 128 meets the rate at the output rows only because ``bw_post`` requests its write bursts ahead of their data (bw_post page). BF16 17 to 64 and INT8 64, 66, 130 and 200 to 64 meet it with every group at its array time (``make bench-top_comb_rate_b`` and ``make bench-top_comb_rate_c``).

The input stage starts reading an interval's rows as soon as the interval enters the side, while its weights are still loading, so it begins a layer a few groups ahead. Over the 12 groups of bench ``top_comb_rate`` that lead hides part of the read limit: INT8 300 to 64 passes at 9.38 cycles per vertex, but a layer of many more groups runs at the read limit of 10.

BF16 clusters
-------------

A BF16 layer runs on the same processing elements as an INT8 layer. Cluster ``(r, c)`` is the 2 x 2 block of elements in rows ``2r`` and ``2r + 1`` and columns ``2c`` and ``2c + 1``, and always lies inside one module. It computes the four sums of those rows and columns with one shared ``bw_agg_float`` adder, the three-stage binary32 adder of ``bw_agg`` behind its exact BF16 product stage. Element ``(v, j)`` keeps the binary32 sum of row ``v`` and column ``j`` in its own 32-bit accumulator register and the finished sum in its own result register, exactly where the INT8 sum of the same row and column is kept.

Operands use the elements' 8-bit links. The sequencer issues one ``k`` every four cycles. Three cycles after the issue, the link of row ``v`` carries the low byte of activation ``h[v][k]`` and, in the next cycle, its high byte. The link of column ``j`` carries ``W[k][j]`` in the same two cycles. The valid, first and last flags travel with the low byte only, and the links are idle in the other two cycles of the ``k``. The skew is that of INT8, so a byte reaches element ``(v, j)`` ``v + j`` cycles after it enters the array. The sequencer holds the activation column and the second weight word for the high-byte cycle, so the array takes only 8-bit lanes.

An element in BF16 mode multiplies nothing. In the cycle in which its operand registers hold a low byte (valid high), it copies the byte arriving on its input link and the low byte into its 16-bit product register, which then holds one whole BF16 operand until the next ``k`` arrives four cycles later. The four elements of a cluster hold different operands:

.. list-table::
   :header-rows: 1

   * - Element
     - Holds
     - Held in cycles
   * - ``(2r, 2c)``
     - activation ``a0`` of row ``2r``
     - ``B + 1`` to ``B + 4``
   * - ``(2r, 2c + 1)``
     - weight ``w1`` of column ``2c + 1``
     - ``B + 2`` to ``B + 5``
   * - ``(2r + 1, 2c)``
     - weight ``w0`` of column ``2c``
     - ``B + 2`` to ``B + 5``
   * - ``(2r + 1, 2c + 1)``
     - activation ``a1`` of row ``2r + 1``
     - ``B + 3`` to ``B + 6``

``B`` is the cycle in which element ``(2r, 2c)`` holds the low byte, ``4 + 2r + 2c`` cycles after the issue. The cluster takes its flags from that element and selects one term per cycle: ``a0 * w0`` in cycle ``B + 2``, ``a0 * w1`` in ``B + 3``, ``a1 * w0`` in ``B + 4`` and ``a1 * w1`` in ``B + 5``. Each operand is selected inside the cycles in which it is held. The selected pair is registered and enters the adder's product stage in the next cycle. The adder takes the accumulator of the term's element from a register loaded in the cycle the term enters, and returns the sum four cycles after the term entered, in cycle ``B + 7`` to ``B + 10``, when it is written into that accumulator (and into the result register on the last ``k``). When the next term of the same accumulator enters in the cycle of that write, the accumulator register takes the sum from the adder's output, so every accumulator adds one term every four cycles, in ascending ``k``. On the first ``k`` the accumulator register is loaded with -0, and the adder returns the product unchanged, so a sum starts from its first product. The operand selects are registered one-hot signals, all low outside BF16 terms, so the adder's inputs do not toggle while INT8 runs.

Every cluster completes one term per cycle, so the 512 clusters of the full array give 512 BF16 MACs per cycle, a quarter of INT8. The links are busy in two of the four cycles of a ``k``. In INT8 mode an element works as before. BF16 adds a select in front of its product register and one in front of its accumulator and result registers, and no stage, so INT8 keeps its 2,048 MACs per cycle.

The last sum of row ``v`` and column ``j`` is written at the end of cycle ``11 + v + j`` after the issue of the last ``k``, one cycle later for an odd ``v``, so row ``v`` is complete ``75 + v`` cycles after the issue of the last ``k`` (``76 + v`` for an odd row) and is read ``76 + v`` cycles after it, through the INT8 readout. The first result of row ``v`` that the next tile writes is written at the end of cycle ``11 + v`` after that tile's last ``k`` is issued, so the last ``k`` of two BF16 tiles must be issued at least 66 cycles apart, the INT8 rule.

Each pair of modules has a format register that sets its elements and clusters to INT8 or BF16. A tile is started only on pairs whose format is the tile's format, and a pair changes format only while no tile is in it and no operand has been issued to it for 128 cycles, which covers the adder's last writes and the readout of the last tile. A change of format therefore costs what a change of mode costs.

Split mode
----------

In split mode the top pair (rows 0 to 15, modules top left and top right) belongs to side 0 and the bottom pair (rows 16 to 31) to side 1. The bottom pair then takes its activations and weights from side 1 through skew registers of its own, delayed by row and column as the top pair's, instead of from the top pair. Each pair is 16 vertices by 64 outputs at 1,024 INT8 or 256 BF16 MACs per cycle, in the format of its own side, and its results are read through a readout port of its own (rows 0 to 15 through the joined port, rows 16 to 31 through the bottom port). A side in split mode runs each 64-wide tile of a group of 32 vertices twice: rows 0 to 15, then rows 16 to 31, each over all of ``k`` and each with the timing of rows 0 to 15 of a joined tile. The beats of a group therefore leave in the same order as in joined mode, and every sum is the same sum in the same ``k`` order, so the results are bit-identical. In BF16 this holds because a cluster never spans the two pairs, and the bottom pair's clusters in split mode see their operands at the times of the top pair's clusters.

Each pair reads only its own side's weight half, and the two halves are single-port RAMs, so both pairs read in the same cycle. Two sides never run the same context at once (see below), and a half holds the weights of one context, so the two pairs always read different halves.

.. list-table::
   :header-rows: 1

   * - Mode
     - When
   * - split
     - both sides have a group in the array (state run), and neither waits for an older interval of its context on the other side, in either format
   * - joined under side ``s``
     - otherwise, when side ``s`` is ready to start a tile, and the side whose interval arrived first when both are ready

The mode is chosen per tile. A side asks at the start of each tile (before ``k = 0``, and before both halves of a split tile). A tile in the array is never cut: the mode changes only when no side is between the first and last ``k`` of a tile and no operand has been issued for 128 cycles, which covers the skew, the products and the readout of the last tile. A joined array passes from one side to the other without that wait when both sides run the same format, because both use the same skew registers, and the 66-cycle rule between tile ends is then kept over both pairs. A pass to a side of the other format waits for the format change of both pairs (see `BF16 clusters`_).

A side starts a tile only when its tile output has room for 32 rows (two tile entries for a split tile), so a side whose tile stream is stalled by ``bw_post`` stops at a tile boundary and does not hold the array. The other side then takes the array joined, or stays split and runs on its own pair.

Two intervals of one context are never in tiles at once, and they run in arrival order. The younger one can be in the other side's table while the older one runs, and it starts its first tile once the older one has issued its last ``k``, while the older one's last tiles are still in the array and its tile output. When an interval enters a side's table, ``bw_comb`` notes which entries of the other side are still unfinished (one bit per entry, four entries in all), and it clears a bit when that entry finishes. A side does not start a tile while a noted entry of the same context is unfinished, and when both sides are ready to run joined, the side whose interval arrived first goes first. The order is therefore kept however many intervals pass through one side while an interval waits on the other, which a count of arrivals of any fixed width would not do. The beats of the younger interval also wait in their tile output until every beat of the older one has left on the other stream, so the beats of one context reach ``bw_post`` in interval order on the two streams. The array does not wait for them. Each side counts the tiles of every context that leave its stream, sent or dropped (``retired``, four bits per context). When a tile ends, it keeps the count at which every tile of its context then held by the other side will have left, and its beats are offered only once the other side's count has reached that mark. The tiles held on the other side at that moment are all older, because the younger interval issues nothing while an older interval of its context is unfinished, and the other side's younger tiles wait for this one in the same way, so the count never passes the mark while a tile waits. A tile of a killed context is dropped without waiting. The queued tiles of the killed work are added to ``retired`` at the kill and not again when they are dropped, so a tile of the reopened context on the other side does not wait for them, even while they wait behind another context's tile that ``bw_post`` does not take. The exception is a tile with a beat on offer at the kill. That beat is kept until taken, so the tile counts toward the mark until it leaves, and the other stream never offers the context beside it.

A planner does not take a second weight half for its side while the other side has a streamed group under way or about to start. A group counts from the cycle in which its side's planner takes up the job of its first pass until its last pass ends, and every group queued on that side counts as well. Counting from the first issue instead would leave a gap of a few cycles after the load of a first pass, in which a planner of the other side that follows that load hits on the half and claims it beside its own stalled job. Such a group can be wider than a half of the output buffer of ``bw_post`` (a BF16 ``flen_out`` above 512), and then it holds the whole buffer until its last beat, so the tiles of the other side wait and their job keeps its half. If that side also held the other half for a preloaded pass, the group's next pass would find no half and no layer would complete. The planner instead waits, without reserving a half, until its side's own jobs have ended, and the side with the open group loads its next pass into the free half. A planner held in this way is not followed by the other side for the same matrix.

While both pairs run, both weight halves are held by queued jobs, so no weights are preloaded. The next context's weights load as soon as one side's last job that uses a half has ended. In joined mode the preload works as before: the next interval's weights load into the half that the current job does not use.

.. list-table::
   :header-rows: 1

   * - Rate (bench ``comb_split``, test ``test_split_rate``)
     - Required
     - Measured
   * - INT8 500 x 128, 256 vertices on each side, weights loaded, side 0 split throughout
     - 62.5 cycles per vertex (1,024 MACs per cycle on its pair)
     - 62.52 cycles per vertex (1,024 MACs per cycle)
   * - the same on side 1, which runs joined for its last tiles once side 0 is done
     - 62.5 cycles per vertex or less
     - 61.12 cycles per vertex (1,047 MACs per cycle)
   * - BF16 128 x 128, 128 vertices on each side, weights loaded (bench ``comb_split_b``, ``test_split_rate_bf16``)
     - 64 cycles per vertex (256 MACs per cycle on its pair)
     - 64.00 cycles per vertex on each side (256 MACs per cycle)

Each figure is the time between the last beats of a side's two intervals, without backpressure. The test fails above the peak plus four cycles per group of 32 vertices and a margin of 0.2 cycles per vertex.

BF16 arithmetic
---------------

The BF16 modules follow the interface specification exactly, including the flush of subnormal inputs and results and the canonical NaN.

The reduction lane ``bw_comb_flane`` has the same nine-cycle latency as the INT8 lane, so it can share the delay RAM and the row metadata pipeline. ``bw_comb_frecip`` delivers ``fp32(1/n)`` 33 cycles after the count, as the integer divider does. It normalizes the count, finds 25 quotient bits of ``2^49`` over the normalized count with one bit per stage, rounds to nearest even and returns +0 for a count of 0.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - register of the inputs, with the lane's own copy of ``fp32(1/n)``
   * - 2
     - eight 12 x 6 partial products of ``acc * fp32(1/n)``, and the exponent range checks for each normalization step
   * - 3
     - sum of the partial products (48 bits)
   * - 4
     - normalize, round to nearest even, flush or saturate
   * - 5
     - MEAN: the product, +0 when ``n`` is 0; otherwise ``acc``
   * - 6
     - round to BF16 (nearest even, canonical NaN 0x7FC0, subnormal flushed)
   * - 7 to 9
     - delay to the INT8 latency

The clusters of the array (see `BF16 clusters`_) form each product exactly in binary32 and add it with one rounding to nearest even. Sum lanes at or past ``flen_out`` are cleared before a beat leaves, because a BF16 product of a zero weight and an infinite or NaN activation is NaN.

Tile output
-----------

Each side sends its beats on its own lane of ``m_tile_*`` (lane ``h`` for ``bw_pipe`` half ``h``), with its own valid and ready. Each beat carries the interval's info (unchanged in both passes of a chain), the vertex, the first column of the tile, 64 sums (INT32 in INT8 layers, binary32 in BF16 layers, lanes past ``flen_out`` zero), the bias of those columns (lanes past ``flen_out`` zero) and ``m_tile_pass`` (0, or 1 in the second pass of a chain, where ``flen_out`` and the bias are those of ``DESC2``). Beats leave per group of 32 vertices (starting at ``IV_BASE``), tile by tile, and by ascending vertex within a tile. ``m_tile_iv_last`` marks the last beat of each pass of the interval. ``bw_post`` relies on that order to find groups.

Chained layers
--------------

An interval whose ``DESC`` has ``mlp_next`` runs its first pass like any other interval, with the weights and bias of ``DESC``. When the input stage has read all of its rows, it does not release the half. The half is kept instead, with the interval's info, until ``s_hdone_valid`` names that half. The interval then re-enters the table as its second pass, ahead of any new interval on ``s_iv``, and is planned, read and combined with the fields of ``DESC2``: ``flen_in`` is the hidden width, the input stage reads the hidden rows and the beats have ``m_tile_pass`` high. The second pass releases the half as usual. ``s_hdone_valid`` for a half that is not kept is ignored. It cannot come too early, because the half is kept as soon as the answers to the interval's last row reads have arrived, and the last beat of the first pass leaves at least the lane latency, one tile and the readout delay (more than 140 cycles) later.

The weight tags tell the two descriptors apart, so a layer that runs several chained intervals in a row keeps the first matrix in one weight half and the second in the other and loads each once, when both fit a half. An interval of another context between them evicts one of the two. The next context's weights are then loaded only when one of its halves is free of queued jobs.

If the owner of a kept half is killed before the second pass has entered the table, ``bw_comb`` releases the half itself. The release waits for a cycle in which the input stage releases nothing. A kill during the second pass is handled like any other kill.

Kill
----

When ``ctx_kill`` of an interval's context is high, the entry is marked killed. The input stage stops issuing reads for it, waits for the answers already requested and then releases the half, because ``bw_pipe`` frees a combining half only on release. A loader cancels a load of that context and drops its beats by generation. The sequencer skips the jobs of the interval without issuing, one group per cycle. Tags of the context are invalidated, so that a reopened context never hits on weights of the old tenant. Beats of the context that were not yet offered on ``m_tile_*`` are dropped. A beat already offered is kept until taken. Tiles of the context queued in a tile output behind another context's tiles are counted at the kill, stop counting for ``idle`` at once and are dropped when they reach the head, also if the context has been reopened by then, because they are older than any tile of its new work. ``idle[c]`` is high when no interval entry, kept half, load, tag or tile in flight belongs to context ``c``. A killed entry that waits behind another interval on its side stops counting once its half is released, so the kill does not wait for the array to finish the interval ahead of it. The entry itself stays in the table until the sequencer skips it, and a new interval of the reopened context on the other side is not held back by it.

Sizes
-----

The description above is the full size. The array has ``BW_PIPE_ELEMS`` rows and ``BW_TILE_OUT`` columns (size section of ``rtl/bw_defs.vh``), and every part that holds a row or a tile follows them: a group has ``BW_PIPE_ELEMS`` vertices, a row read brings ``BW_PIPE_ELEMS`` elements (``m_cr_group`` counts blocks of that many, ``$clog2(1024 / BW_PIPE_ELEMS)`` bits per lane), the activation buffer has ``BW_PIPE_ELEMS`` banks, a split pair has half the rows, a beat carries ``BW_TILE_OUT`` sums and the bias RAMs hold ``BW_TILE_OUT / 16`` beats of 16 values per tile. The field widths of the job and of the readout follow from these in ``rtl/bw_comb_job.vh``. The unit is built for ``BW_PIPE_ELEMS`` of 32 or 16 and ``BW_TILE_OUT`` of 64 or 32.

The weight buffer, the loaders and the planner do not change with the sizes. They work in 64-byte words, one word per input row and 64 bytes of a weight row, so a job still names a first word and a word count. The sequencer cuts the words into tiles by column: a word holds 64 INT8 or 32 BF16 columns. At 64 columns an INT8 tile is one word and a BF16 tile two (the second read in the cycle after the issue, as above). At 32 columns an INT8 tile is one half of a word, the low half for an even tile and the high half for an odd one, and a BF16 tile is one word, so the second read is left out. Word ``t * flen_in + k`` of a half holds the same bytes at every size, and every sum is formed from the same products in the same order, so the beats differ only in their width and in the group of 16 or 32 vertices they belong to.

The time constants of the array stay at their full-size values: the readout 69 cycles after a tile's last ``k`` in INT8 and 76 in BF16, and the 66-cycle gap between tile ends. A smaller array completes a row earlier and holds it in its result registers until the next tile's last ``k`` reaches them. The first column is overwritten at the same time at every size, so that happens after the readout, as at full size. The tile output reserves room for ``BW_PIPE_ELEMS`` rows in a sum FIFO of three times that depth.

.. list-table::
   :header-rows: 1

   * - Size
     - Full (``rtl/bw_defs.vh``)
     - Reduced (``syn/bw_size_reduced.vh``)
   * - ``BW_PIPE_ELEMS``: array rows, vertices per group, elements per row read, activation banks
     - 32
     - 16
   * - ``BW_TILE_OUT``: array columns, sums per beat
     - 64
     - 32
   * - INT8 MACs per cycle (BF16 a quarter)
     - 2,048
     - 512
   * - INT8 tiles per 64-byte weight word
     - 1
     - 2

At the reduced sizes ``make pnr UNIT=bw_comb PNR_LAYOUT=0`` synthesizes the unit to 1,124,286 cells, 238,991 of them registers, with 64 ``fakeram7_256x256`` and 700 ``fakeregfile_128x64`` macros, far above the 40,000 to 120,000 cells at which a unit lays out in minutes. The INT8 elements, the BF16 clusters and the lanes of the two input stages make up most of it, and they follow the shared sizes rather than any depth of the unit. The unit has not been laid out.

Verification
------------

Four benches in ``dv/units/comb`` (``comb_unit``, ``comb_split``, ``comb_bf16`` and ``comb_chain``, each run by ``make test``) drive ``bw_comb`` with a model of ``bw_pipe`` (answers three cycles after a request on the lane that asked, a half offered only while ``bw_comb`` does not hold it), a model of the hidden-row report of ``bw_post`` (``s_hdone_valid`` a set delay after the last beat of a first pass), a weights window that answers reads out of order on both ports with random latency, free read beats on ``rd_avail`` that are unlimited unless a test withholds them from a context, and random backpressure on every ready, each tile stream on its own. Expected beats come from the reference model's rounding functions and a NumPy matrix product in INT8, and in BF16 from the model's binary32 functions (``fp32(1/n)``, one rounding per product and per sum in ascending ``k``, BF16 rounding with flush and canonical NaN), never from the design. Hidden rows are random INT8 or BF16 values, as the unit does not depend on how ``bw_post`` made them. The bound checker ``dv/checkers/bw_comb_checker.sv`` checks the handshakes of both lanes and both streams, the read rules, half ownership (taken free, read and released only while held, and each side reads only its own half) and weight-buffer ownership (a side reads only a half tagged for its own context, the two sides never read one half in the same cycle, a load never meets a read of its half and never targets a half in use). For split mode it checks that the mode changes only while no tile is in the array and the array has been quiet, that split tiles issue only in split mode and joined tiles only in joined mode and one side at a time, that an issue reaches only pairs set to its format, that a pair changes format only after 128 quiet cycles with no tile in it, and that no context has beats offered on both streams at once. It numbers the intervals on arrival without wrap and checks that a side never issues for an interval while an earlier interval of the same context is unfinished on the other side, and that the two sides are never in a tile of one context at once. A tile's context is taken from its last issue, because a BF16 tile stays in the array for three cycles after its last ``k`` while the side may already show the context of its next job. It also checks that the beats of a context leave in interval order over both streams, with no beat of one interval between those of another, pass by pass. It queues each interval per context and pass when it is taken, names it by ``LAYER_SEQ`` and ``IV_BASE``, clears the queues of a killed context, and leaves out a beat that stays offered over a kill. It also checks that a side never uses both weight halves while the other side has a streamed group queued or under way, that the input stage holds at most two slots (four for rows of up to 512 elements), and that the sequencer never reads a block of the activation slot of its current group after the input stage has written a row of a later group into it.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_smoke``
     - one small interval
   * - ``test_weights_past_4g``
     - a 128 x 128 weight matrix and a bias row of 100 entries, each from 0xFFFFFF80 across 4 GB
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
   * - ``test_slot_count_change``
     - intervals with ``flen_in`` above and below 512 in turn on one side, so that a slot is refilled with rows of another length while the group of the interval before still holds it
   * - ``test_hub_intervals``
     - two intervals of 0 vertices (``END_VERTEX`` equal to ``IV_BASE``) between two intervals of one layer, then another context: no beat and no row read for the empty ones, all five halves released, every other beat exact
   * - ``test_kill``
     - kill in mid-interval: no new beat of the context, its half is released, it is idle within 1,500 cycles, and the other context's results are exact
   * - ``test_order_after_many``
     - an interval waits on side 1 for its read beats while four intervals of other contexts pass on side 0, and the next interval of its context arrives on side 0: the two run in arrival order
   * - ``test_kill_behind_stalled_tiles``
     - kill of a context whose tile waits in a side's tile output behind another context's tile that ``bw_post`` does not take: idle within 1,500 cycles, its rows never leave, and after a reopen only the new work's beats do
   * - ``test_reopen_beside_stalled_tiles``
     - kill of a context with two tiles queued on stream 0 behind another context's tile that ``bw_post`` does not take, then a reopen on side 1 with a third context behind it: both are offered on stream 1 and exact within 1,000 cycles while stream 0 stays stalled
   * - ``test_reopen_beside_offered_beat``
     - kill of a context while its beat is offered on stream 0 and not taken, then a reopen on side 1: the beat stays offered, the new beats wait until it is taken, so the context is never offered on both streams, and then match exactly
   * - ``test_kill_behind``
     - kill of an interval that waits on the same side behind a long interval of another context: it is idle within 1,500 cycles, and the other context's results are exact
   * - ``test_reset``
     - reset in mid-traffic and an interval offered in the first cycle after reset
   * - ``test_random``
     - eight intervals of random shape, context and reduction on a fixed seed, with a repeated layer and heavy backpressure
   * - ``test_split_two_contexts``
     - two contexts (500 x 128 and 300 x 65) ready together: their beats overlap in time, each leaves on its own stream, the array splits, both exact
   * - ``test_split_join_switch``
     - a lone 500 x 128 interval runs joined, a second context arrives and the array splits, then the first runs joined again (mode changes exactly joined, split, joined)
   * - ``test_split_streamed``
     - a 600 x 520 matrix streamed in passes on one side beside a 200 x 100 interval of another context on the other
   * - ``test_split_preload``
     - a third context's weights load only after both pairs hold a weight half, and all three are exact
   * - ``test_split_rate``
     - two contexts of 500 x 128 with 256 vertices, two intervals each, without backpressure: the rate of each pair in split mode
   * - ``test_split_bf16_beside_int8``
     - a BF16 interval (with NaN, infinities and subnormals) and an INT8 interval of another context: their beats overlap in time, the pairs run BF16 above and INT8 below, both exact
   * - ``test_split_two_bf16``
     - two BF16 contexts split, both exact
   * - ``test_split_join_switch_bf16``
     - a lone BF16 interval runs joined, an INT8 context arrives and the array splits, then the BF16 interval runs joined again (mode changes exactly joined, split, joined)
   * - ``test_split_kill_bf16``
     - kill of a BF16 context in split mode: no beat after the kill, idle within 1,500 cycles, the INT8 context on the other pair exact
   * - ``test_split_reset_mixed``
     - reset while BF16 and INT8 run split, then a BF16 interval taken in the first cycle after reset
   * - ``test_split_rate_bf16``
     - two BF16 contexts of 128 x 128 with 128 vertices, two intervals each, without backpressure: the rate of each pair
   * - ``test_limited_load_beside_open``
     - a context with no free read beats offers no weight read and keeps its half, while a 500 x 128 interval of another context loads and completes on the other side; the first then completes once its beats are free
   * - ``comb_bf16`` ``test_bf16_smoke``, ``test_bf16_sizes``
     - BF16 ``flen_in`` 1 to 500 and ``flen_out`` 1 to 250, including back-to-back tiles of ``flen_in`` 16 (held to the 66-cycle rule) and 17
   * - ``comb_bf16`` ``test_bf16_streamed``
     - BF16 300 x 600, 700 x 130 and 200 x 1,024, streamed in passes of 8, 4 and 16 words per ``k``
   * - ``comb_bf16`` ``test_bf16_mean_specials``
     - BF16 MEAN with counts 0 to 12,345, and NaN, infinities, signed zeros and subnormals in rows and weights
   * - ``comb_bf16`` ``test_mixed_formats``
     - INT8 and BF16 intervals of four contexts in turn, with repeated layers and heavy backpressure
   * - ``comb_bf16`` ``test_bf16_preload``
     - BF16 weights of a second context load while the first computes, and a third interval of the first layer loads nothing
   * - ``comb_bf16`` ``test_bf16_kill``
     - kill of a BF16 context in mid-interval while an INT8 context completes
   * - ``comb_bf16`` ``test_wide_groups_beside``
     - two contexts with BF16 groups wider than an output-buffer half (4 x 992 and 2 x 591, two layers each, one per side), each streamed in two passes, with a model of ``bw_post`` in which such a group holds the whole output buffer from its first beat to its last: every layer completes
   * - ``comb_bf16`` ``test_follow_beside_stalled_job``, ``test_follow_between_groups``
     - an INT8 interval whose tiles are not taken holds one weight half on side 0, while side 1 loads the first pass of a BF16 128 x 600 interval and the next interval of that context on side 0 follows the load, once for the interval's only group and once for the reload of the first pass between two groups: every interval completes
   * - ``comb_bf16`` ``test_rate_int8``, ``test_rate_int8_short``, ``test_rate_bf16``
     - the steady-state rates in the table under `Array`_, without backpressure
   * - ``comb_bf16`` ``test_rate_int8_66``, ``test_rate_int8_80``, ``test_rate_int8_256_64``
     - INT8 66 x 128, 80 x 128 and 256 x 64 without backpressure, against ``max(flen_in, 66)`` cycles per tile
   * - ``comb_bf16`` ``test_rate_bf16_17``, ``test_rate_bf16_24``
     - BF16 17 x 128 and 24 x 128 without backpressure, against ``4 * flen_in`` cycles per tile
   * - ``comb_chain`` ``test_chain_int8``
     - two chained INT8 intervals of one layer around a plain interval of another context, every hidden row read once
   * - ``comb_chain`` ``test_chain_reuse``
     - three chained intervals of one layer load each of the two matrices once
   * - ``comb_chain`` ``test_chain_bf16``
     - chained BF16 intervals 500 to 128 to 40 and 40 to 300 to 65
   * - ``comb_chain`` ``test_chain_late_hdone``
     - a late hidden-row report: the other half serves another context meanwhile, and the kept half is released once, after the second pass
   * - ``comb_chain`` ``test_chain_reset``
     - reset while a BF16 half waits for its hidden rows, then an interval on that half taken in the first cycle after reset
   * - ``comb_chain`` ``test_chain_kill_waiting``, ``test_chain_kill_at_hdone``, ``test_chain_kill_second``
     - kill while the half waits for the hidden rows, in the cycle after the report, and during the second pass: the half is released once, the context is idle within 1,500 cycles, the other context's results are exact

The unit bench ``comb_unit`` runs on the reduced sizes (``BW_SIZE_REDUCED``) in ``make test``, under Verilator, and on the full array as ``comb_unit_full`` in ``make test-long``. ``comb_bf16_reduced`` and ``comb_chain_reduced`` run the BF16 and chain benches on the reduced sizes, all but the eight rate tests of ``comb_bf16``, outside CI (``make bench-comb_bf16_reduced`` and ``make test-long``). The benches take the array shape from the port widths.

The INT8 lane, the BF16 modules of the input stage and the array have benches of their own, each run by ``make test`` on the simulator. Expected values come from the integer, binary32 and BF16 functions of the reference model (``dv/model``). Bench ``comb_cluster`` drives ``bw_comb_array`` directly, with the byte schedule of `BF16 clusters`_ and the readout times of the sequencer. The bound checker ``dv/checkers/bw_comb_cluster_checker.sv`` checks that a cluster starts a ``k`` at most once every four cycles (a faster feed would overwrite a held operand before its second term), that its adder never takes two terms in one cycle, that every row read returns a row two cycles later and that no row is valid in reset.

.. list-table::
   :header-rows: 1

   * - Bench and test
     - What it covers
   * - ``comb_frecip`` ``test_recip``
     - ``fp32(1/n)`` for 3,000 counts from 1 to ``2^24 - 1``, powers of two included
   * - ``comb_fmul`` ``test_products``
     - 8,000 random, special, halfway and range-edge binary32 products
   * - ``comb_lane`` ``test_lane``
     - 6,000 INT8 elements at one per cycle with and without MEAN, counts of 0, sums at the INT32 limits, random and edge ``agg_mult`` and ``agg_shift`` (two thirds of the shifts chosen to leave the result inside the INT8 range)
   * - ``comb_flane`` ``test_lane``
     - 6,000 elements with and without MEAN, counts of 0, NaN, infinities, subnormals and BF16 ties
   * - ``comb_cluster`` ``test_tiles``
     - BF16 tiles of ``flen_in`` 17, 33, 128, 17, 1 and 2 back to back at the 66-cycle rule, joined, read at the BF16 readout times
   * - ``comb_cluster`` ``test_gaps_specials``
     - gaps between ``k``, NaN, infinities, signed zeros and subnormal operands
   * - ``comb_cluster`` ``test_split_formats``
     - split pairs: BF16 on the top pair beside INT8 on the bottom pair, then BF16 on both after a quiet change of the bottom pair's format
   * - ``comb_cluster`` ``test_format_change``
     - INT8, BF16 and INT8 tiles on the joined array with a quiet change of format between them
   * - ``comb_cluster`` ``test_reset``
     - reset in the middle of a BF16 tile and a new tile in the first cycle after reset

Synthesis
---------

``make synth UNIT=bw_comb`` synthesizes the unit alone at full size with the port budgets. It was run twice on this design. The first run counted 510,225 flip-flops (719,054 for the design with a separate BF16 array) and a worst setup slack of -277.2 ps at 425 MHz on 16,493 endpoints, worst on the INT8 accumulate of an element, where one first flag gated the adder inputs of all 32 bits, then on the cluster adder's last stage (-265 ps) and on the operand select into its product stage (-195 ps). The element now keeps a copy of the first flag per byte and selects after the add, and the cluster registers its selected operands. The second run, on the design as it stands, counts 536,413 flip-flops, against a budget of 400,000, and a worst slack of -275.8 ps on 10,383 endpoints. The breakdown below is read from the instance names of that netlist.

.. list-table::
   :header-rows: 1

   * - Part
     - Flip-flops
   * - processing elements: accumulators, results, products or held BF16 operands, operands and flags
     - 210,926
   * - cluster adders (512 x 165)
     - 84,480
   * - cluster operand and accumulator operand registers (512 x 64)
     - 32,768
   * - cluster term schedule
     - 9,580
   * - skew registers of both pairs
     - 38,460
   * - row readout of both ports
     - 20,490
   * - two input stages
     - 94,958
   * - two sequencers with their tile outputs
     - 29,771
   * - interval tables and the rest of the two sides
     - 7,758
   * - weight buffer tags and loaders
     - 7,165

Every element register is read or written in every cycle of a tile and stays in flip-flops. The input stages are the largest part that is not, and moving their staging behind the RAM wrappers, as well as cutting the interval tables to the fields they use, has not been done. In the second run the element accumulate fails by up to 53 ps in a few elements (synthesis builds the 32-bit add as a ripple carry chain of about 2.0 ns), and the cluster fails in the product stage of ``bw_agg_float`` itself (from the registered operands to ``term_reg``, -275.8 ps on 7,010 endpoints) and in its last stage (``stage_b_magnitude_reg`` to ``sum_reg``). The operand select is no longer on a failing path. The stages of ``bw_agg_float`` are shared with ``bw_agg`` and were not changed.

Known weaknesses
----------------


* Each side has its own input stage, so the 64 INT8 and 32 BF16 lanes, the two dividers, the delay RAM, the park queue of 64 rows and the activation banks (2 x 32 x 1,024 x 16 bits in each of two sets) are there twice. The sum FIFO of the tile output (96 rows of 2,048 bits, in RAM) is also there twice. The area has not been measured.
* A change of mode costs at least 128 cycles without issue. A side that waits long for its input slot, or whose stream stalls, can make the array change mode often, each time at that cost.
* A side waiting in split mode for its input slot still holds its pair, so the other side runs at half rate until the mode changes.
* An interval's array time has a floor of 66 cycles per tile (17 ``k`` in BF16), so layers with ``flen_in`` below 66 (17 in BF16) run below peak.
* While a chained layer keeps one half between its passes and the other half holds a second interval, ``bw_pipe`` cannot offer a third, so aggregation of the next interval waits for the hidden-row report. A layer whose two matrices each fill a weight half leaves no half for another context's preload until the layer ends.
* A chained interval waits for ``s_hdone_valid`` without a time limit. Only a kill of its owner ends the wait, so a missing report from ``bw_post`` holds a half until software aborts the context.
* A matrix of three or more passes is reloaded for every group of 32 vertices, which costs ``flen_in * flen_out`` bytes of reads per group.
* Each loader keeps at most 64 beats in flight. A load of 500 x 128 is 1,008 beats, so at a 170-cycle round trip it needs about 2,700 cycles by count (not measured). It is hidden only when the previous interval computes at least that long.
* The tile output sends one beat per cycle at most and keeps the 66-cycle rule per tile, so ``flen_in`` between 32 and 66 is limited by the array, not by ``bw_post``.
* The input stage keeps 32 BF16 lanes beside the 32 INT8 lanes, and the activation banks are 16 bits wide for both formats.
* A change of format on a pair costs at least 128 cycles without an issue to that pair, as a change of mode does. Intervals of two formats that alternate on one side of a joined array pay it at every interval.
* The adders of the clusters are clocked while INT8 runs. Their operand selects are low then, so their inputs hold still, but their registers are not gated.
* The cluster schedule relies on the four-cycle latency of ``bw_agg_float``, the BF16 lane of ``bw_agg``. If that latency changes, the accumulator write no longer meets the next term of the same accumulator, and bench ``comb_cluster`` fails.
* The binary32 multiplier decides the flush after rounding with an unbounded exponent. The reference model rounds on the subnormal grid first, so the two can differ for an exact product within half a subnormal step below ``2^-126``. No test reaches that case.
* The unit misses 425 MHz in ``make synth UNIT=bw_comb`` (see Synthesis above), also in the INT8 element accumulate by up to 53 ps. The widest single-stage operations are the 65-bit adds of the input stage and the 1,024-bit byte shifter of the row slicer.
