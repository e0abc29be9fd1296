bw_post
=======

The post unit turns the accumulator beats of ``bw_comb`` into output rows. It applies the bias, the INT8 requantization or the BF16 rounding and the activation, collects the rows of each group of 32 vertices in a 64 KB output buffer, writes them to memory in bursts, folds the readout range into a readout row, and reports a layer complete once all of its writes are acknowledged. For the first pass of a chained layer it writes the hidden rows back to ``bw_pipe`` instead of memory.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W`` and ``BW_TILE_OUT`` is a power of two from 16 to 64. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bw_post.v``
     - lanes, placement of each beat in its group, readout row writer, stalls, idle
   * - ``bw_post_buffer.v``
     - regions, region choice, group records, rotate stage, output buffer RAM, burst writer
   * - ``bw_post_intake.v``
     - the fronts of both tile streams, the order of a context's beats across them, and the turn between them
   * - ``bw_post_front.v``
     - input queues of one tile stream, descriptor selection by pass, BF16 beat split and the three placement stages
   * - ``bw_post_lane.v``
     - bias, requantization, saturation and ReLU of one INT8 element
   * - ``bw_post_flane.v``
     - bias, ReLU and rounding of one BF16 element
   * - ``bw_post_fadd.v``
     - binary32 adder with round to nearest even
   * - ``bw_post_readout.v``
     - readout rows of the eight contexts, INT32 and binary32 folds, MEAN scaling
   * - ``bw_post_hidden.v``
     - hidden-row queue, widening to 32 bits, ``m_hdone_*``
   * - ``bw_post_done.v``
     - outstanding bursts per context and completions

Ports
-----

Besides the ports described in the microarchitecture document, the unit has these.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``wr_debt[7:0]``
     - in
     - write token bucket of the context in debt (from ``bw_marb``); no burst of such a context is started
   * - ``s_tile_pass``
     - in
     - pass of a chained layer: 0 writes hidden rows, 1 uses ``DESC2``
   * - ``m_hw_*``
     - out
     - hidden rows to ``bw_pipe`` (valid/ready)
   * - ``m_hdone_valid``, ``m_hdone_half``
     - out
     - one-cycle pulse after the last hidden row of an interval was taken

Input
-----

``bw_comb`` sends two tile streams, one per ``bw_pipe`` half (lane ``h`` of every ``s_tile_*`` port), and each stream has a front of its own (``g_front[h]``). A beat taken on a stream enters an eight-entry data queue and, three cycles later, an eight-entry control queue. The first of those cycles registers the fields of the beat, the second forms partial products of the two halves of the vertex with the row length and clamps the rows left in the interval to one group, and the third adds the partial products and multiplies the clamped count by the row length. No product starts at the port, and no wide difference of products follows the control queue. The control word is built from the descriptor that applies to the beat: ``DESC`` for a plain layer, ``DESC2`` for the second pass (``s_tile_pass`` high) of a layer whose ``DESC`` has ``mlp_next``. A first-pass beat of such a layer is a hidden beat and takes ``DESC``'s ``flen_out``, ``out_mult``, ``out_shift`` and ``act``, with no readout and no layer end.

The placement works in bytes. A row is ``flen_out * esize`` bytes, and the control word carries ``vertex * row`` and the bytes from the vertex to the end of its group, ``min(END_VERTEX - vertex, 32) * row``. A BF16 beat of 64 elements is 128 bytes, so the control queue sends it to the next stage as two beats of 32 elements (``beat_sub`` 0 and 1), the second only when the row has more than 32 elements left. The data queue is popped with the last of the two. Three registered stages then place the beat: the first forms differences of single fields, the second the sums that give the group span and the byte of the beat within its group, and the third holds the beat until it can be taken.

The lanes take one beat per cycle from one of the two fronts. The front in turn keeps it while its beat is taken, and the turn passes to the other front after a whole beat (both 64-byte halves of a BF16 beat) or in any cycle in which the beat in turn is not taken, for example because its region is full. A front whose context cannot go on therefore stalls only its own stream, and with it only the side of ``bw_comb`` that feeds it.

Beats of one context leave the fronts in the order they arrived. Each beat is numbered per context as it is queued, and the beat at the head of a front is taken only when its number is the next one of its context. A front can therefore hold two intervals of a context with one of the other front between them. The two fronts hold at most 16 beats, so five bits number them without two queued beats sharing a number. The byte offset of a group in memory and its first product are kept per half (``HALF`` of the beat's info), so beats of two intervals can arrive interleaved.

Lanes
-----

Each beat passes 64 INT8 lanes and 32 BF16 lanes of five registered stages, and the format of the layer picks which bytes go on. A BF16 lane takes the 32 elements of the half of the beat in ``beat_sub``.

.. list-table::
   :header-rows: 1

   * - Stage
     - INT8 lane
     - BF16 lane
   * - 1
     - ``z = sat(y + bias, 32)``
     - ``z = y + bias`` in binary32: specials, order by magnitude, align with a sticky bit
   * - 2
     - four 8 x 16 partial products of ``z * out_mult``, one per byte of ``z``
     - add or subtract the magnitudes, count leading zeros
   * - 3
     - sum of the partial products (49 bits)
     - normalize, round to nearest even, flush a result below the normal range, saturate to infinity
   * - 4
     - add the rounding step of ``out_shift``
     - ReLU when set: a negative ``z`` and -0 become +0, a NaN stays NaN
   * - 5
     - arithmetic shift, saturation to 8 bits, ReLU when set
     - round to BF16 (nearest even, canonical NaN 0x7FC0)

Subnormal values of ``y`` and of the bias are treated as zero of the same sign.

Output buffer and regions
-------------------------

``bw_comb`` sends the beats of an interval in groups of up to 32 vertices that start at ``IV_BASE + 32 g``, tile by tile. The rows of a group are contiguous in memory, so each group is collected whole in the buffer and written as one run of beats.

The buffer is 1,024 beats of 64 bytes in 64 byte-wide banks (``bw_ram_1r1w``, 1,024 x 8 bits each). It has two regions of 512 beats (32 KB). Each region is a ring with its own allocation pointer, its own queue of eight group records and its own write cursor. On the first beat of a group, the group takes ``span = ceil((off + rows * row) / 64)`` beats of one region, where ``off`` is the offset of its first byte within its beat. A region belongs to the context of the groups it holds, and a group of context ``c`` from half ``h`` is placed by this rule:

1. in a region that ``c`` already holds, region ``h`` first, unless the region holds the group of the other half that is still waiting for beats;
2. otherwise in an empty region, region ``h`` first;
3. otherwise the beat waits in the third input stage.

A context therefore holds at most one region while the other region has work of another context, and a context whose writes are held cannot take the second region from the others. A group that needs more than 512 beats (INT8 rows close to 1,024 bytes with an unaligned start, or BF16 rows over 512 elements) takes both regions as one ring of 1,024 beats and waits until both are empty. Such a group spans at most 1,024 beats, because ``x_out`` is 128-byte aligned. A readout row is placed by the same rule without a half.

A lane's byte ``j`` of a beat lies at byte ``off + row * (v - v0) + col * esize + j`` of its group. The byte is rotated onto its byte lane and written into the ring beat that holds it, wrapping within its region, so one beat writes up to two ring beats in one cycle. Bytes past the row are not written. The group is complete when its last beat is stored.

The space of a group returns to its region one cycle after the group retires (its last beat is read for a burst, or a kill drops it), and a group over both regions releases them in that cycle too. The space count is thus updated from registers rather than from the head lookup of the same cycle.

Writes
------

The writer requests bursts ahead of their data. Each region has an issue cursor on its oldest group that is not yet fully requested, and such a group may be requested when it is complete, its context is not killed and ``wr_debt`` of its context is low. When both regions have such a group, they take turns burst by burst. Each region keeps its own cursor, so a group is finished in several turns and never waits for the other region. A request is offered at most every second cycle and, once offered, is held until it is taken. Bursts are at most 16 beats and never cross a 1 KB offset boundary.

A taken request enters a queue of three bursts, which holds bursts of one context at a time. A group of another context is requested only once the queue is empty, so a killed context never has a burst queued behind the data of another context, which the port may hold. The data side reads the beats of the oldest queued burst from the ring, one per cycle while the four-entry queue in front of ``m_wd_*`` has room. The first beat of a group has strobes from byte ``off`` on and the last beat up to the group's last byte, so no byte is written twice or outside the rows. A group retires when its last beat is read. Its issue cursor has passed to the next group when the last burst was requested, so the requests of the next group overlap the reads of the last one.

Requests run ahead because ``bw_rob`` passes no data beat of a burst until the burst's request has reached it, five cycles after the request is taken on ``m_wr_*`` (``bw_mpu`` takes three, ``bw_marb`` and the port tracker one each). A writer that requested each burst only after reading the previous one would leave the port idle for two cycles per burst, and the nine bursts of a group of the first layer in the table below would take 146 cycles (0.88 beats per cycle). BF16 layers with a short ``flen_in`` need the most write bandwidth, because every 64-wide tile adds 64 beats to its group.

.. list-table::
   :header-rows: 1

   * - Layer
     - Combination per group of 32 vertices
     - Beats per group
     - Beats per cycle needed
   * - BF16 17 to 128
     - 2 tiles of 68 cycles, 136 cycles
     - 128 in nine bursts when ``x_out`` is off the 1 KB grid
     - 0.94
   * - BF16, ``flen_in`` 16 or less
     - 66 cycles per tile
     - 64 per tile
     - 0.97

With requests ahead, the writer loses no cycle between bursts or groups once the groups are complete.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Make target
     - Result
   * - Three complete BF16 groups, rows of 256 bytes from an ``x_out`` off the 1 KB grid, each data beat held until five cycles after its request (``test_write_rate``)
     - ``make bench-post_unit``
     - 384 beats in 384 cycles, 1.00 beats per cycle
   * - The same at the reduced sizes, groups of 16 vertices
     - ``make bench-post_unit_reduced``
     - 192 beats in 192 cycles
   * - Output rows of BF16 17 to 128 in the block on a fixed 40-cycle memory (``test_rate_bf16_17_to_128``)
     - ``make bench-top_comb_rate``
     - 4.25 cycles per vertex against 4.25, 136 cycles between the last rows of two groups

Each context has a count of bursts without a write response. When the writer has sent the last group of a layer (the last beat of an interval whose info has ``LAYER_LAST``, or the readout row), the context waits for its count to reach zero, and ``m_done_*`` is then pulsed for one cycle with the context and ``RING_IDX``. When several contexts are ready in the same cycle, the lowest is reported first.

Readout
-------

When the readout field of the applicable descriptor is set, every output beat of a vertex from ``ro_first`` to ``ro_last`` is folded into its context's readout row, which holds 16 tiles of 64 values (one 128 x 2,048-bit ``bw_ram_1r1w`` for all contexts). The beat of ``ro_first`` loads the values and later beats combine with them in ascending vertex order.

.. list-table::
   :header-rows: 1

   * - Format
     - SUM
     - MEAN
     - MAX
   * - INT8
     - add with saturation to 32 bits
     - as SUM, then ``rshift_away(sum * recip(n), 32)``
     - signed maximum
   * - BF16
     - binary32 addition with round to nearest even
     - as SUM, then times ``fp32(1/n)`` with one rounding
     - canonical NaN if either value is NaN, otherwise the larger with -0 below +0

An INT8 fold reads the row in one cycle, combines in the next and writes in the third, with the two writes before it forwarded. Which copy to combine with (the write of this cycle, the one before it, or the RAM) is decided one cycle ahead from the address of the next fold and held in registers, one copy per value, so only the saturating add is on the loop from one fold to the next. Because the value added is one byte, the add sums the low eight bits and steps the upper 24 bits up or down by one beside it, and the saturation test and the MAX compare are formed from the same parts. A BF16 fold needs the three-cycle adder, so a readout beat of a BF16 layer is taken only when no other readout beat is in the lanes or the fold. By its stage count a BF16 readout beat then takes about 11 cycles per 32 elements; this was not measured.

The last beat of a layer with readout arms the row writer, and no further beat is taken until the row has been placed. The writer waits 40 cycles for ``recip(n)`` and ``fp32(1/n)`` from pipelined dividers and for the lanes and folds to drain, takes a region for ``4 * flen_out`` bytes at ``ro_ptr``, and places the row 16 values per cycle through the rotate stage. Each quarter row leaves the row RAM six cycles after its read is issued: the RAM read, the quarter select, and four stages of MEAN scaling (``EM_LAT`` in ``bw_post.v``). The layer's completion is attached to this group.

Hidden rows
-----------

A hidden beat takes no buffer space. After the lanes it enters an eight-entry queue, and it is taken from the input only while the queue has room for it and every hidden beat already in the lanes. The queue drives ``m_hw_*``: ``m_hw_vertex`` is ``v - IV_BASE``, ``m_hw_first`` the beat's first column, ``m_hw_mask`` bit ``g`` is set when element ``first + 16 g`` is inside the row and, in BF16, lies in the half of the beat that the entry carries. INT8 values are sign-extended and BF16 values are placed in the upper 16 bits of a binary32 word. Elements between the hidden width and the next multiple of 16 are written with the output of zero sums, which is zero. ``m_hdone_valid`` is pulsed with the half one cycle after the entry of the interval's last beat is taken.

Kill
----

When ``ctx_kill[c]`` is high, a beat of context ``c`` offered on ``s_tile_*`` is accepted also while the queues of its front are full, in the cycle after it is first offered, and it is then dropped without entering them. Beats of ``c`` queued before or during the kill are dead. Each front counts them per context, and because they are the oldest beats of ``c`` in their front, they are recognized and dropped when they reach the lanes, also after ``c`` is reopened. They are not ordered with the other front, and they pass a readout row of another context that waits for space. Beats already in the lanes are not stored or queued. A group record of ``c`` at the head of a region is dropped, complete or not, and its space is freed, in any cycle in which no group ends, once no burst of the group is queued or offered. A burst whose request has been taken on ``m_wr_*``, also in the cycle of the kill, is finished with all its data beats, and its group waits for them. A pending readout row of ``c`` is abandoned. A hidden row of ``c`` is withdrawn from ``m_hw_*`` one cycle after the kill and dropped, and no ``m_hdone_valid`` follows for it. The write count of ``c`` is held at zero and its pending completion is cleared. ``idle[c]`` is high when no live beat of ``c`` is in the fronts or the lanes, no group record or hidden row of ``c`` is held, no burst of ``c`` is being sent, its count is zero and no completion is pending.

Sizes
-----

The description above is the full size. A beat carries ``BW_TILE_OUT`` values and a group has ``BW_PIPE_ELEMS`` vertices, as ``bw_comb`` sends them (size section of ``rtl/bw_defs.vh``). The unit has ``BW_TILE_OUT`` INT8 lanes and ``BW_TILE_OUT / 2`` BF16 lanes, so a beat that leaves the lanes always holds ``BW_TILE_OUT`` bytes, and a BF16 beat is split into two halves of ``BW_TILE_OUT / 2`` elements. The readout row of a context holds ``1024 / BW_TILE_OUT`` tiles, and the row writer places a quarter tile per cycle (``BW_TILE_OUT`` bytes). ``m_hw_mask`` has ``BW_TILE_OUT / 16`` bits, and ``m_hw_first`` is a multiple of ``BW_TILE_OUT``. The widths that follow from these are in ``rtl/bw_post_tile.vh``.

The output buffer does not change. It keeps one byte-wide bank per byte of a 64-byte memory beat, and the rotate stage places the ``BW_TILE_OUT`` bytes of a beat at their byte offset, into one or two ring beats, with the bytes of other beats written by their own beats. The writer and its strobes work on whole memory beats as before, so memory receives the same bytes at every size, in bursts that follow the groups.

.. list-table::
   :header-rows: 1

   * - Size
     - Full
     - Reduced
   * - ``BW_TILE_OUT``: values per beat, INT8 lanes
     - 64
     - 32
   * - ``BW_PIPE_ELEMS``: vertices per group
     - 32
     - 16
   * - Readout tiles per row
     - 16
     - 32

At the reduced sizes ``make pnr UNIT=bw_post PNR_LAYOUT=0`` synthesizes the unit to 263,702 cells, 52,588 of them registers, with 608 ``fakeregfile_128x64`` macros. The 64 byte banks of the output buffer take 512 of the macros, eight each, because a bank of 1,024 x 8 bits is tiled from macros 64 bits wide.

Verification
------------

The unit bench ``dv/units/post`` (bench ``post_unit``, also run under Verilator) drives ``bw_post`` with beats in the order ``bw_comb`` sends them, random valid gaps, random backpressure on both write channels and on ``m_hw_*``, and write responses with random latency on both ports. Expected values come from the rounding and binary32 functions of the reference model (``dv/model/arith.py``) and its readout functions, never from the design. The bench keeps a byte map of memory and fails on a byte written twice, a byte outside the layer's rows, a missing or wrong byte, a strobed byte with unknown data, a burst crossing 1 KB and a completion before the layer's writes are acknowledged. Hidden rows are compared element by element with the expected interval when its ``m_hdone_valid`` arrives. The bound checker ``dv/checkers/bw_post_checker.sv`` checks the handshakes (including ``m_hw_*``), that the live beats of each context leave the two fronts in the order they were queued, outputs in reset, burst shape and ``m_wd_last``, completion only after acknowledgement, the region bounds, that a group leaves the buffer only when whole, that a group ends at the head of its region and that a dropped head has no burst requested.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_rows``
     - INT8 ``flen_out`` 128, 63, 1 and 65, intervals not aligned to groups, rows not aligned to beats
   * - ``test_wide_rows``
     - INT8 rows of 1,023 and 1,024 bytes, groups of up to 513 beats
   * - ``test_kill``
     - kill in mid-layer: no burst of the context after the kill, no completion for it, idle within 1,500 cycles, and the next context's layer exact
   * - ``test_reset``
     - reset in mid-traffic and a beat taken in the first cycle after reset
   * - ``test_readout``
     - INT8 SUM, MEAN and MAX rows with ``ro_ptr`` not aligned to a beat, ranges over one, 31 and 62 vertices, ``flen_out`` 63 to 1,024
   * - ``test_rows_past_4g``
     - output rows from ``x_out`` 0xFFFFFF80 and a readout row from ``ro_ptr`` 0xFFFFFFF0, both across 4 GB
   * - ``test_kill_timing``
     - kills on 40 consecutive cycles (3 of them on the cycle a request of the killed context is taken in the last run, none at the reduced sizes), then four kills on a request of the killed context that is held until the kill
   * - ``test_random``
     - ten INT8 layers of random ``flen_out``, interval size, output offset, activation and readout
   * - ``test_bf16_rows``
     - BF16 bias, ReLU and rounding with NaN, infinities, signed zeros, subnormals, halfway and cancelling sums, ``flen_out`` 1 to 1,024 (groups of both regions)
   * - ``test_bf16_readout``
     - BF16 SUM, MEAN and MAX rows, ranges of one to 62 vertices, ``flen_out`` up to 1,024
   * - ``test_hidden_rows``
     - chained INT8 and BF16 layers with hidden widths 128, 70, 1 and 33: hidden rows, masks, one ``m_hdone_valid`` per interval, then the second pass with ``DESC2`` output and readout
   * - ``test_interleaved``
     - two intervals of two contexts, one per half on its own stream at the same time, with INT8 and BF16, readout and chained layers
   * - ``test_throttled_region``
     - one context in write debt with responses 200 to 400 cycles late: the other context completes while no burst of the held context is issued, in sequence and interleaved, then the held context completes
   * - ``test_kill_features``
     - kills during hidden writes with ``m_hw_ready`` mostly low, during interleaved intervals, of a context held in debt, and during a BF16 readout layer: the other context exact, no write of the killed context after the kill, idle within 1,500 cycles
   * - ``test_idle_slot_reuse``
     - a group slot reused by another context: every context without work stays idle in every cycle
   * - ``test_kill_behind_held_burst``
     - a context killed with a finished group while the writer waits on another context's request (``m_wr_ready`` low) or data (``m_wd_ready`` low): idle within 1,500 cycles during the hold, no burst or completion of it, which at the reduced sizes needs the rule that the burst queue holds one context
   * - ``test_kill_behind_readout``
     - a context killed with beats in a front while a readout row of another context waits for space: its beats are dropped and it is idle within 1,500 cycles, and after it reopens none of them is placed
   * - ``test_kill_behind_stalled_group``
     - a context killed with beats queued in a front behind a group of another context that waits for space while its writes are held: idle within 1,500 cycles, its later beats accepted from a full front, and after a reopen a new layer of it on the other stream completes and none of the old beats is written
   * - ``test_order_across_fronts``
     - intervals of two vertices of one context in turn on both halves, queued with the writes held so that a front holds two of them: order between the fronts, and every row and the readout row written when the completion leaves
   * - ``test_kill_on_done``
     - a kill in the cycle a completion of the context leaves, whose pick saw no kill
   * - ``test_kill_with_queued_bursts``
     - a context killed while three of its requests wait for data held by ``m_wd_ready``: their beats are sent, no request follows the kill, the context is idle within 1,500 cycles, and both regions then serve two new layers exactly
   * - ``test_write_rate``
     - three complete BF16 groups drained with every data beat held until five cycles after its request, at no less than 64 / 66 beats per cycle

The bench ``post_unit_reduced`` runs the same tests on the reduced sizes (``BW_SIZE_REDUCED``, groups of 16 vertices given by ``+rows=16``).

The BF16 lane and its adder also have benches of their own (``post_flane`` and ``post_fadd``), with 8,000 random and special elements each.

Limits and weaknesses
---------------------

* Each tile stream is shared by the intervals of its half. When a held context's own region is full, its next group waits in the third input stage of its front and the later beats of that stream wait too, but the other stream goes on.
* While one front's beat waits, the turn passes to the other front every cycle, so the lanes take at most one beat every two cycles from a front that shares them with a waiting one.
* Dead beats stay in their front until the beats ahead of them leave, and they take queue space from the beats behind them until then.
* A group over 512 beats waits until both regions are empty. The other stream goes on meanwhile, so a group of it that waits for its later beats completes and drains, but the other context can take a region again with its next group, and the large group may wait until the other context's interval ends. No test covers this case.
* A burst is offered only while its context is out of debt, but ``bw_marb`` may still hold an offered burst when a completion record of the same context pushes the bucket below its floor. The writer then waits for the bucket to refill.
* The readout rows keep the fold order only when the beats of one context arrive in ascending vertex order. The order rule between the fronts keeps it, as long as ``bw_comb`` never offers two intervals of one context at once.
* A readout row costs about ``60 + flen_out / 16`` cycles at the end of its layer, during which no beat of any context is taken. Each BF16 readout beat takes about 11 cycles per 32 elements.
* A request is offered at most every second cycle, so bursts of one beat (groups of 64 bytes or less) drain at half a beat per cycle. Bursts shorter than five beats were not measured against the five-cycle request latency of the block.
* Requests run ahead within one context only. When the regions of two contexts take turns, every burst waits for the queue to empty, and the port loses about two cycles per burst as it would without requests ahead. This case was not measured.
* In ``make synth`` the unit misses 425 MHz by 170.0 ps on 344 endpoints. The MEAN readout scaling (the ``g_mean`` products and their 65-bit sum) misses by up to 170.0 ps, the BF16 bias adder of the lanes behind the front pick by 85.1 ps, the INT8 lanes' sum of partial products by 54.8 ps and the intake's vertex partial products by 50.9 ps. The intake path into ``p1_bytes_reg`` and the ring space count pass.
