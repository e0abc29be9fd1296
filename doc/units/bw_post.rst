bw_post
=======

The post unit turns the accumulator beats of ``bw_comb`` into INT8 output rows, writes them to memory through a 64 KB output buffer that coalesces them into bursts, folds the rows of the readout range into a readout row, and reports a layer complete once all of its writes are acknowledged. Only INT8 layers run through the unit. The BF16 output lane is built and tested as a separate module but is not yet connected, so BF16 output and readout are not built (see `Not built`_).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bw_post.v``
     - group placement, output buffer, burst flusher, write counts, completion, idle
   * - ``bw_post_front.v``
     - input queues and the three stages that place a beat in its group
   * - ``bw_post_lane.v``
     - bias, requantization, saturation and ReLU of one element
   * - ``bw_post_readout.v``
     - readout rows of the eight contexts, MEAN scaling of a finished row
   * - ``bw_post_done.v``
     - outstanding bursts per context and completions
   * - ``bw_post_flane.v``
     - BF16 bias, ReLU and rounding of one element
   * - ``bw_post_fadd.v``
     - binary32 adder with round to nearest even

Input
-----

A beat taken on ``s_tile_*`` enters an eight-entry data queue (sums and bias) and, one cycle later, an eight-entry control queue together with the products ``vertex * flen_out``, ``END_VERTEX * flen_out`` and the low six bits of ``(vertex mod 64) * (flen_out mod 64)``. ``s_tile_ready`` is high while the data queue has room, so it does not depend on the buffer state. Three registered stages then place the beat: the first forms differences and compares of single fields (offset of the vertex in its interval, bytes left in the interval, offset of the row in its group), the second forms the sums (ring span of the group, byte of the beat within the group), and the third holds the beat until it can be taken. No stage contains a multiply and an add.

Lanes
-----

Each beat passes 64 lanes of five registered stages, which apply the post processing of the interface specification exactly.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``z = sat(y + bias, 32)``
   * - 2
     - two 16 x 16 partial products of ``z * out_mult``
   * - 3
     - sum of the partial products (49 bits)
   * - 4
     - add the rounding step of ``out_shift``
   * - 5
     - arithmetic shift, saturation to 8 bits, ReLU when ``act`` is set

The BF16 lane ``bw_post_flane`` has the same five-cycle latency and applies the BF16 post processing of the interface specification. It is not yet instantiated in ``bw_post``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``z = y + bias`` in binary32: specials, order by magnitude, align with a sticky bit
   * - 2
     - add or subtract the magnitudes, count leading zeros
   * - 3
     - normalize, round to nearest even, flush a result below the normal range, saturate to infinity
   * - 4
     - ReLU when set: a negative ``z`` and -0 become +0, a NaN stays NaN
   * - 5
     - round to BF16 (nearest even, canonical NaN 0x7FC0)

Subnormal values of ``y`` and of the bias are treated as zero of the same sign, so a sum of +0 and a negative subnormal bias is +0.

Groups and the output buffer
----------------------------

``bw_comb`` sends the beats of an interval in groups of up to 32 vertices that start at ``IV_BASE + 32 g``, tile by tile. The rows of a group are contiguous in memory, from ``x_out + flen_out * v0`` for ``flen_out * rows`` bytes, so each group is collected whole in the output buffer and written as one run of beats.

The buffer is 1,024 beats of 64 bytes in 64 byte-wide banks (``bw_ram_1r1w``, 1,024 x 8 bits each). It is used as a ring. On the first beat of a group (column 0 of the group's first vertex), the group takes ``span = ceil((off + rows * flen_out) / 64)`` beats of the ring, where ``off`` is the offset of the group's first byte within its beat, and gets one of eight group records. The first beat of a group waits in the third input stage while the ring or the records are full. An INT8 group spans at most 513 beats, so a group always fits once the groups ahead of it have been written.

A lane's byte ``j`` of the beat for vertex ``v`` and column ``col`` lies at byte ``off + flen_out * (v - v0) + col + j`` of the group. The byte is rotated onto its byte lane and written into the beat of the ring that holds it, with its own bank address, so one beat writes up to two ring beats in one cycle. Bytes past ``flen_out`` are not written. The group is complete when its last beat is stored.

Writes
------

The flusher takes complete groups in order. It cuts each group into bursts of at most 16 beats that never cross a 1 KB offset boundary, issues each burst on ``m_wr_*`` (``m_wr_len`` is the beat count minus one) and then its data beats on ``m_wd_*`` through a four-beat queue. The first beat of a group has strobes from byte ``off`` on and the last beat up to the group's last byte. Every other beat is full. A beat that is shared with the neighboring group, or with rows outside the layer, is therefore written by each group with its own strobes, and no byte is written twice or outside the rows.

Each context has a count of bursts without a write response, raised by each ``m_wr_*`` handshake and lowered by each ``s_wb0_*`` and ``s_wb1_*`` response of that context (both may arrive in one cycle). When the flusher has issued the last group of an interval whose info has ``LAYER_LAST``, the context waits for its count to reach zero and then ``m_done_*`` is pulsed for one cycle with the context and ``RING_IDX``. When several contexts are ready in the same cycle, the lowest is reported first.

Readout
-------

When ``readout`` is set, every output beat of a vertex from ``ro_first`` to ``ro_last`` is folded into its context's readout row, which holds 16 tiles of 64 INT32 values (one 128 x 2,048-bit ``bw_ram_1r1w`` for all contexts). The beat of ``ro_first`` loads the values, and later beats add with saturation to 32 bits (SUM and MEAN) or keep the maximum (MAX). A fold reads the row in one cycle, combines in the next and writes in the third, and the two writes before it are forwarded because they may not be in the RAM yet. Beats of one column arrive in ascending vertex order, so the fold order is the one the interface specification gives.

The last beat of a layer with ``readout`` arms the row writer, and no further beat is taken from the input stages until the row has been placed. The writer waits 40 cycles for ``recip(n)`` from a pipelined divider (``n = ro_last - ro_first + 1``) and for the lanes and folds to drain. It then takes ring space for ``4 * flen_out`` bytes at ``ro_ptr`` as one more group and places the row 16 values per cycle through the same rotate stage as the output beats, MEAN values scaled by ``rshift_away(sum * recip(n), 32)``. The layer's completion is attached to this group instead of the last row group, so ``m_done_*`` follows the readout row's write responses.

Kill
----

When ``ctx_kill[c]`` is high, beats of context ``c`` are accepted and dropped on ``s_tile_*``, and beats already in the lanes are not stored. A group record of ``c`` at the head of the ring is dropped, complete or not, and its ring space is freed. A burst whose request has been taken on ``m_wr_*``, also in the cycle of the kill, is finished with all its data beats, because the write lane expects them. A pending readout row of ``c`` is abandoned. The write count of ``c`` is held at zero and its pending completion is cleared, so no completion is reported for a killed layer. ``idle[c]`` is high when no beat of ``c`` is in the lanes, no group record of ``c`` is held, no burst of ``c`` is being sent, its count is zero and no completion is pending.

Verification
------------

The unit bench ``dv/units/post`` (bench ``post_unit``, run by ``make test``, also under Verilator) drives ``bw_post`` with beats in the order ``bw_comb`` sends them, random valid gaps, random backpressure on both write channels and write responses with random latency on both ports. Expected bytes come from the reference model's rounding functions. The bench keeps a byte map of memory and fails on a byte written twice, a byte outside the layer's rows, a missing or wrong byte, a strobed byte with unknown data, a burst crossing 1 KB and a completion before the layer's writes are acknowledged. The bound checker ``dv/checkers/bw_post_checker.sv`` checks the handshakes, outputs in reset, burst shape and ``m_wd_last``, completion only after acknowledgement, the ring bound and that a group leaves the buffer only when whole.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_rows``
     - ``flen_out`` 128, 63, 1 and 65, intervals not aligned to groups, rows not aligned to beats
   * - ``test_wide_rows``
     - rows of 1,023 and 1,024 bytes, groups of up to 513 beats
   * - ``test_kill``
     - kill in mid-layer: no burst of the context after the kill, no completion for it, idle within 1,500 cycles, and the next context's layer exact
   * - ``test_reset``
     - reset in mid-traffic and a beat taken in the first cycle after reset
   * - ``test_readout``
     - SUM, MEAN and MAX rows with ``ro_ptr`` not aligned to a beat, ranges over one, 31 and 62 vertices, ``flen_out`` 63 to 1,024
   * - ``test_random``
     - ten layers of random ``flen_out``, interval size, output offset, activation and readout on a fixed seed
   * - ``test_kill_timing``
     - 40 kills at spread times, including one on the cycle a request of the killed context is taken: data beats stay matched to their requests and the other context completes exactly

The BF16 lane and its adder have benches of their own (``post_flane`` and ``post_fadd``, run by ``make test``), with expected values from the binary32 and BF16 functions of the reference model. Subnormal operands are flushed before the model's add, as the interface specification requires.

.. list-table::
   :header-rows: 1

   * - Bench and test
     - What it covers
   * - ``post_fadd`` ``test_sums``
     - 8,000 random, special, cancelling and halfway binary32 sums
   * - ``post_flane`` ``test_lane``
     - 8,000 elements with and without ReLU, NaN, infinities, signed zeros, subnormals and cancelling pairs

Not built
---------

The following parts of the architecture are not built in this version, and no test covers them:

* BF16 output. The lane above is built but not used. The placement must write two bytes per element (a 64-column beat is 128 bytes and can touch three ring beats), and BF16 rows of 2 KB would need groups of 16 vertices to fit the ring.
* BF16 readout (binary32 sums in vertex order, MEAN times ``fp32(1/n)``, MAX with the NaN and signed-zero rules, FP32 values). ``bw_comb_frecip`` and ``bw_comb_fmul`` give the MEAN scaling and ``bw_agg_float`` with a multiplier of 1.0 gives the sum and maximum, but none is connected to the readout rows.
* Hidden rows of a chained layer (``mlp_next``) written back into ``bw_pipe``. No port exists for them, so a chain writes the first layer's rows at its ``x_out`` and completes as one plain layer.

Known weaknesses:

* A readout row costs about ``60 + flen_out / 16`` cycles at the end of its layer, during which no beat of any context is taken.

* One group is flushed at a time and a burst's data follows its request, so the write lane loses one cycle per burst.
* Groups leave the ring in arrival order through one flusher. A context whose writes are held by its write token bucket therefore holds the groups of every other context behind it, and with them ``bw_comb``. The architecture's fix for this case (two regions that drain independently) is not built.
* Timing at 425 MHz has not been checked by synthesis.
