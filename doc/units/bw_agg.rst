bw_agg
======

The aggregation engine applies each edge item from ``bw_gather`` to the accumulators of its destination and writes finished rows into the aggregation buffer in ``bw_pipe``. It contains sixteen SIMD16 cores (``bw_agg_core``). Each core has sixteen INT8 lanes (``bw_agg_lane``) and eight BF16 lanes (``bw_agg_float``), so one 256-byte chunk is applied in every cycle, as 256 INT8 or 128 BF16 elements. All lanes take the same edge, each on its own element of the chunk (vertex-disperse mode). A row longer than one chunk arrives as consecutive chunk items of the same edge.

Element ``i`` of INT8 chunk ``c`` is row element ``256c + i`` and sits in lane ``i mod 16`` of core ``i / 16``. Element ``i`` of BF16 chunk ``c`` is row element ``128c + i`` and sits in BF16 lane ``i mod 8`` of core ``i / 8``, which is where its two bytes arrive. Every accumulator word holds one chunk, so BF16 uses the low half of each word.

Each core holds three small RAMs, all behind ``bw_ram_1r1w``:

.. list-table::
   :header-rows: 1

   * - RAM
     - Words per core
     - Contents
   * - accumulators
     - 8 x 512 bits
     - the current destination's row, one word per chunk
   * - partial rows
     - 4 x 512 bits
     - answers of ``m_pr_*`` waiting for their items
   * - carry
     - 2 x 32 x 256 bits
     - one hub row per context, four words of two halves (4 KB per context over the sixteen cores)

A BF16 chunk fills half a carry word, so the carry RAM is split into a lower and an upper half that are written apart. BF16 chunk ``c`` goes to word ``c / 2`` and half ``c mod 2``.

Items enter through a four-item queue (``bw_agg_queue``) whose entries are visible to the control logic. The head of the queue is the item the engine accepts. A 1,024 x 13-bit RAM in ``bw_agg`` keeps the term count of every destination of the current work unit, and eight 24-bit registers keep the term count of each context's carried hub row.

Pipeline
--------

An item is accepted from the head of the queue in cycle 0 and passes registered stages. The multiply and the add never share a stage. INT8 items write in stage 3. BF16 items take three stages for the binary32 add and write in stage 5. A work unit has one format and the engine is empty between work units, so the two depths never mix.

.. list-table::
   :header-rows: 1

   * - Stage
     - INT8
     - BF16
   * - accept
     - start source, multiplier, shift, write mask, running term count
     - the same
   * - 1
     - 8 x 16 signed product and its scaling, reads of the accumulator, partial-row and carry RAMs
     - exact 8 x 8 significand product with flush and canonical NaN, the same reads
   * - 2
     - add with saturation, or compare
     - order the operands, align with sticky bit, compare for MAX and MIN
   * - 3
     - write the accumulator and carry words, offer the row write
     - add or subtract, count leading zeros
   * - 4
     -
     - normalize, round to nearest even, flush tiny results, infinities and NaN
   * - 5
     -
     - write the accumulator and carry words, offer the row write

The term of an item follows the interface specification. Every BF16 term is a product, so SUM real edges, MEAN, MAX and MIN multiply by 1.0 (0x3F80), which also flushes and canonicalizes the input.

.. list-table::
   :header-rows: 1

   * - agg
     - INT8 real edge
     - INT8 self edge
     - BF16 real edge
     - BF16 self edge
     - Combine
   * - SUM
     - ``x << 15``
     - ``(x * self_weight) << 1``
     - ``x * 1.0``
     - ``x * self_weight``
     - add
   * - SUM_COEF
     - ``x * coef``
     - ``x * coef``
     - ``x * coef``
     - ``x * coef``
     - add
   * - MEAN
     - ``x``
     - ``x``
     - ``x * 1.0``
     - ``x * 1.0``
     - add
   * - MAX, MIN
     - ``x << 15``
     - ``x << 15``
     - ``x * 1.0``
     - ``x * 1.0``
     - compare

On a self edge the ``coef`` field carries the self coefficient under SUM_COEF and ``self_weight`` under SUM. INT8 adds saturate to 32 bits after every term. BF16 MAX and MIN give the canonical NaN once any term is NaN and order -0 below +0.

The pipeline stalls only when a row write in the write stage is refused (``m_pw_ready`` low). Then every stage holds, and so do the RAM read registers, because every RAM read and write is qualified by the same advance signal.

Running value and bypass
~~~~~~~~~~~~~~~~~~~~~~~~

The first edge of a run takes its running value from one of four sources, and later edges from the accumulator of their chunk.

.. list-table::
   :header-rows: 1

   * - Item
     - Running value
   * - ``run_first`` and ``dst_first``, not a hub continuation
     - none, the result is the term itself
   * - ``run_first`` and ``dst_first`` of a hub piece that is not the first, carry slot valid
     - carry word of the context and chunk
   * - ``run_first`` without ``dst_first``, same destination as the previous run of the work unit, or a hub
     - accumulator (the run continues)
   * - ``run_first`` without ``dst_first``, another destination
     - partial row read from ``bw_pipe``
   * - not ``run_first``
     - accumulator

The accumulator word of a chunk is read in stage 1 and written in the write stage, so an item that closely follows another of the same chunk would read a stale word. The source is therefore resolved when an item leaves stage 1, by chunk index alone.

* If the item about to enter the write stage has the same chunk, its result is taken from the write stage.
* If the item in the write stage has the same chunk, the word written in that advance is taken, because the RAM read in the same edge does not see it.
* Otherwise the RAM is read.

In INT8 back-to-back edges of the same destination with a row of 256 elements or fewer (one chunk) add one term per cycle through the first bypass. In BF16 the adder needs three cycles, so an item that continues a chunk is held at the head of the queue while an item of the same chunk is in stage 1 or 2. A BF16 row of one chunk (128 elements or fewer) therefore runs at a third of the rate and a row of two chunks at two thirds. The chunk index is enough because a new run never reads the accumulator before its first edge has written every chunk.

Partial rows
~~~~~~~~~~~~

The partial row of a run is requested when the run's first edge enters the queue, so the read overlaps the items ahead of it. Whether a run needs a partial row is decided in stream order at the queue input with the same rule as at the head. Each chunk item of the first edge sends one ``m_pr`` request (``m_pr_first`` is 256 times the chunk in INT8 and 128 times the chunk in BF16) and enters the queue in the next cycle. At the head the item is held until its answer has arrived. An answer that arrives in the cycle of acceptance is enough, because it is written before the item reads it in stage 1.

The first request of a run waits while an item of the queue or of any stage still holds a write of the same destination. ``bw_pipe`` orders a read after every write it accepted in an earlier cycle, so the read returns the written row. The count RAM is read with the first request, and the count rides in the queue with the item. Because the destination's previous run belongs to the same work unit and has already left the queue, every read outstanding belongs to the work unit in the engine, and a kill of its context accounts for all of them. At most four answers are outstanding or waiting.

Row writes and counts
~~~~~~~~~~~~~~~~~~~~~

Every item with ``run_last`` writes its chunk from the write stage (``m_pw_first`` as for the partial read, ``m_pw_mask`` covering the granules of the chunk inside ``pad16(flen_in)``, at most eight granules in BF16). The write that carries ``dst_last`` has ``m_pw_final`` and the destination's term count. A run that ends in one window and continues in the next writes its row although the next run does not read it back, because the next item is not visible when the write is made.

Hubs
~~~~

A hub piece writes nothing to ``bw_pipe`` until the ``dst_last`` of the piece with ``HUB_LAST``. Runs of one piece continue in the accumulators. At ``dst_last`` of any other piece the row goes to the context's carry slot and its count to the carry count register.

.. list-table::
   :header-rows: 1

   * - Carry slot of context c
     - Event
     - Next
   * - empty
     - ``dst_last`` of a hub piece without ``HUB_LAST``
     - valid
   * - valid
     - ``dst_last`` of the piece with ``HUB_LAST``
     - empty
   * - valid
     - ``ctx_kill[c]``
     - empty

A non-first piece that finds the carry slot empty starts from its first term.

Work-unit completion
--------------------

A marker item is accepted only when every stage is empty and no partial read is outstanding, so the work unit's last row write has been accepted. One cycle later ``m_wudone`` carries the marker's info and ``m_retire`` carries ``AGG_EST``, ``AGG_BOUND`` and the cycles from the first accepted item to the marker, both ends included (1 for a work unit with no edges). The drain costs a few cycles per work unit.

Kill and idle
-------------

While the context of the running work unit is killed, ``bw_agg`` flushes. Stage valids are cleared, no new partial read is sent, answers still returning are dropped, and the engine leaves the work unit once every outstanding read has been answered. Items of a killed context are accepted and discarded whenever they arrive at the queue input or its head, including the marker, and a killed work unit sends no ``m_wudone`` and no ``m_retire``. A row write or partial read being offered when the kill rises can fall without a transfer in the next cycle. ``bw_pipe`` discards writes of a killed context.

``idle[c]`` is registered and is high while no item of ``c`` is queued, no work unit of ``c`` is in the engine and the carry slot of ``c`` is empty.

Not built
---------

* Destination interleaving. Rows of 128 elements or fewer use the lanes of one chunk and the other cores idle, and BF16 does not interleave up to four destinations to keep its adders busy, so every BF16 destination with a short row runs at the reduced rate given above, not only hub pieces.
* A run that starts from a partial row costs one extra cycle at the queue input, and its answer arrives three cycles after the request. With fewer than about three items ahead of it in the queue, the head waits for the rest.
* The engine takes at most one edge item per cycle. On a work unit of 400 destinations of degree 8 with 128 INT8 features over two windows, where one run in ten starts from a partial row, it took 0.91 items per cycle (``make test``, bench ``agg``, ``test_gcn_rate``). It has not been measured against the read-port utilization target, which is a top-level figure.
* Timing has not been measured by a make target. The whole unit was synthesized by hand at the ASAP7 slow corner, outside the make targets, with the RAMs over 4,096 bits as macros, and met the 425 MHz clock. No Liberty model of the macros was read, so their pin timing was assumed, and the critical path runs from the carry RAM through the running-value select into the INT8 adder. Most of the unit's area is flip-flops: the accumulator and partial-row words, which fall under the wrapper's macro threshold, the input queue and the pipeline registers.

Verification
------------

The unit bench ``dv/units/agg`` runs ``bw_agg`` together with ``bw_pipe`` (top ``bw_agg_tb``) with both bound checkers, against an independent NumPy computation of the interface specification's arithmetic (integer arithmetic for INT8, binary32 with flushing for BF16). The bench plays ``bw_edge``, ``bw_gather`` and ``bw_comb``. It cuts intervals into work units and hub pieces, forms windows of source rows, holds row writes back at random to stall the engine, and reads every row back through ``s_cr``. You run it with ``make test``, which runs it as bench ``agg`` on the simulator and under Verilator, and the BF16 lane alone as bench ``agg_float``. If you change the stage count of either lane, the bypass selection and the BF16 hold must change with it.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_sum_coef_128``
     - SUM_COEF with self loop, flen 128, several windows per destination
   * - ``test_sum_coef_500``
     - SUM_COEF, flen 500, stream gaps and write stalls
   * - ``test_sum_self_weight``
     - SUM with a Q2.14 self weight, flen 1,024
   * - ``test_mean_counts``
     - MEAN sums and term counts, vertices with no terms
   * - ``test_max_negative``
     - MAX of all-negative terms over several windows, then MIN
   * - ``test_saturation``
     - SUM that saturates and then falls
   * - ``test_hub_pieces``
     - two hubs cut into pieces through the carry slot
   * - ``test_kill_mid_unit``
     - kill in mid work unit with a hub carried, then a new owner of the half
   * - ``test_reset_mid_traffic``
     - reset in mid work unit, then an interval opened and its first item taken in the first cycle after reset
   * - ``test_two_halves_in_order``
     - two contexts in both halves, handed over in open order
   * - ``test_bf16_sum_coef``
     - BF16 SUM_COEF, flen 300, with special values
   * - ``test_bf16_short_rows``
     - BF16 SUM with rows of one and two chunks, where terms wait for the adder
   * - ``test_bf16_max_special``
     - BF16 MAX and MIN with NaN, infinities, signed zeros and negative terms
   * - ``test_bf16_mean_hub``
     - BF16 MEAN at flen 1,000 with a hub carried in both carry halves
   * - ``test_kill_with_next_queued``
     - kill of the running context while the next context's items are queued and its partial run waits at the input
   * - ``test_flen_602``
     - rows of 602 elements, three INT8 chunks and five BF16 chunks
   * - ``test_gcn_rate``
     - a 3,663-item GCN work unit over two windows, checked, with its item rate logged
   * - ``test_random_layers``
     - eight layers of random format, reduction, row length (1 to 1,024), window height, work-unit cap, hubs, gaps and stalls; the seed is the plusarg ``agg_seed`` (31 by default)
   * - ``test_lane_random`` (``agg_float``)
     - 6,000 random and special products, sums, MAX and MIN through one BF16 lane
