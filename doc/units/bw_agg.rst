bw_agg
======

The aggregation engine applies each beat from ``bw_gather`` to the accumulators of its destination and writes finished rows into the aggregation buffer in ``bw_pipe``. It contains sixteen SIMD16 cores (``bw_agg_core``, one per 16 of the ``BW_LANES`` lanes), the INT8 fold (``bw_agg_fold``) and the decode of the item at the head of the queue (``bw_agg_decode``). The top file ``bw_agg`` keeps the head decision, the partial-read accounting and the work-unit state. The register slice at the port, the BF16 reorder window (``bw_agg_reorder``), the item queue and the stream-order check of the input item (``bw_agg_scout``) are in ``bw_agg_intake``, the term-count RAMs and count bases in ``bw_agg_count``, the stage registers from fold 1 to the write stage in ``bw_agg_stages``, the fold, the cores and the source select in ``bw_agg_lanes``, and the completion, retire and progress reports in ``bw_agg_report``. Each core has sixteen INT8 lanes (``bw_agg_lane``) and eight BF16 lanes (``bw_agg_float``). All lanes work on the same destination, each on its own element of the row (vertex-disperse mode).

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``BW_LANES`` is a power of two of at least 32, ``BW_BEAT_BYTES`` is twice ``BW_LANES``, ``BW_LANES`` times two to the power ``BW_AGG_CHUNK_W - 1`` is two to the power ``BW_VOFF_W`` (1,024), and ``BW_AGG_PARTIAL_SLOTS`` is a power of two of at least 2. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

A beat is one item of the engine. An INT8 beat of a row of 128 elements or fewer holds up to four terms of one destination run, and a row of up to 256 elements up to two, so the engine takes 512 INT8 elements in every cycle. The fold turns the terms of each element into one operand that the lane applies with a single add (see INT8 fold below). Longer INT8 rows and every BF16 row arrive as 256-byte chunks of one term, so a BF16 beat is 128 elements, as before.

A pair beat holds two destination runs in the layout of a four-term beat: the end of the first run in terms 0 and 1, the start of the second run in terms 2 and 3. The second run either ends in the beat or goes on at term 0 of the next beat. The feature stream on the microarchitecture page gives the rules for pair beats. Lanes ``e`` and ``e + 128`` are then not joined, so lane ``e`` accumulates element ``e`` of the first destination and lane ``e + 128`` element ``e`` of the second (see Pair beats below).

Element ``i`` of INT8 chunk ``c`` is row element ``256c + i`` and sits in lane ``i mod 16`` of core ``i / 16``. Element ``i`` of BF16 chunk ``c`` is row element ``128c + i`` and sits in BF16 lane ``i mod 8`` of core ``i / 8``, which is where its two bytes arrive. Every accumulator word holds one chunk, so BF16 uses the low half of each word. A beat of several terms is chunk 0.

Each core holds three small RAMs, all behind ``bw_ram_1r1w``:

.. list-table::
   :header-rows: 1

   * - RAM
     - Words per core
     - Contents
   * - accumulators
     - 8 x 512 bits
     - the current destination's row, one word per chunk, or the rows of up to three interleaved BF16 runs (see BF16 reorder window)
   * - partial rows
     - 8 x 512 bits
     - answers of ``m_pr_*`` waiting for their items
   * - carry
     - 2 x 32 x 256 bits
     - one hub row per context, four words of two halves (4 KB per context over the sixteen cores)

A BF16 chunk fills half a carry word, so the carry RAM is split into a lower and an upper half that are written apart. BF16 chunk ``c`` goes to word ``c / 2`` and half ``c mod 2``.

Beats enter through a two-entry register slice (``bw_skid``) at the port and then a four-item queue (``bw_agg_queue``) whose entries are visible to the control logic. The slice makes ``s_feat_ready`` a register output, because the decision to take an item depends on its destination (partial read and pending writes, see Partial rows), and that decision would otherwise sit between an input and an output of the unit. BF16 layers with rows of 256 elements or fewer reach the queue through the reorder window (``bw_agg_reorder``) described below, and every other item passes that window unchanged. The head of the queue is the item the engine accepts. A 1,024 x 13-bit RAM in ``bw_agg`` keeps the term count of every destination of the current work unit, and eight 24-bit registers keep the term count of each context's carried hub row.

Pipeline
--------

An item is accepted from the head of the queue in cycle 0 and passes registered stages. The multiply and the add never share a stage. INT8 items pass two fold stages ahead of stage 1 and write in stage 3. BF16 items enter stage 1 directly, take three stages for the binary32 add and write in stage 5. A work unit has one format and the engine is empty between work units, so the two depths never mix, and a BF16 item also waits at the head while a fold stage is busy.

.. list-table::
   :header-rows: 1

   * - Stage
     - INT8
     - BF16
   * - accept
     - start source, multiplier and shift of each term, write mask, running term count
     - start source, multiplier, write mask, running term count
   * - fold 1
     - two 8 x 16 signed products per lane and their scaling
     -
   * - fold 2
     - the two terms of each lane as one operand
     -
   * - 1
     - the operands of lanes ``e`` and ``e + 128`` joined in quad beats, reads of the accumulator, partial-row and carry RAMs
     - exact 8 x 8 significand product with flush and canonical NaN, the same reads
   * - 2
     - one add and two compares against the folded bounds, or compare
     - align each operand to the other with sticky bit beside the magnitude compare, which then selects one, compare for MAX and MIN
   * - 3
     - write the accumulator and carry words, offer the row write
     - add or subtract, anticipate the leading one from the operands
   * - 4
     -
     - normalize, round to nearest even, flush tiny results, infinities and NaN
   * - 5
     -
     - write the accumulator and carry words, offer the row write

Stages 2 to 4 of the BF16 adder are arranged for the 425 MHz clock. Stage 2 takes the running value through the bypass select, so it shifts both operands by their exponent differences while the magnitudes are compared, and the compare only picks the shifted one. Stage 3 finds the leading one of a difference from the two operands, beside the subtraction, and may place it one bit too high. Stage 4 has two paths. A sum, or a difference that cancels at most one bit, is shifted by at most one place and rounded. A difference that cancels two or more bits comes from operands at most one exponent apart and is exact, so it takes the long shift by the anticipated count, one more place where that count fell short, and no rounding. The results are the same as with a shift and a rounding in series.

The mode register does not select the running value of a lane. INT8 and BF16 lanes each take their own running-value select, so the mode reaches only the written words and the row write. Each core registers the select and the operation itself, once per INT8 lane and once per BF16 lane, together with its own copy of the BF16 multiplier, so no register of the engine drives the lanes of all sixteen cores. The fold likewise keeps one copy of its operation, quad and join flags per group of 16 lanes.

The term of each edge follows the interface specification. Every BF16 term is a product, so SUM real edges, MEAN, MAX and MIN multiply by 1.0 (0x3F80), which also flushes and canonicalizes the input.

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

On a self edge the ``coef`` field carries the self coefficient under SUM_COEF and ``self_weight`` under SUM. INT8 adds saturate to 32 bits after every term, also inside a beat. BF16 MAX and MIN give the canonical NaN once any term is NaN and order -0 below +0.

INT8 fold
~~~~~~~~~

Adding a term ``t`` and saturating is the function ``x -> clamp(x + t, MIN, MAX)``. Such functions compose in closed form: applying ``(s1, l1, h1)`` and then ``(s2, l2, h2)``, where ``(s, l, h)`` stands for ``x -> clamp(x + s, l, h)``, equals ``(s1 + s2, clamp(l1 + s2, l2, h2), clamp(h1 + s2, l2, h2))``. The fold uses this to turn the terms of one element in a beat into one triple in summation order, and the lane applies the triple to the running value with one add. The result is the same as one saturating add per term, whatever the split of a run into beats.

Each lane takes two terms of its element, so 256 lanes hold 512 terms:

.. list-table::
   :header-rows: 1

   * - Beat
     - Lane ``e`` (``e < 128``)
     - Lane ``e + 128``
   * - four terms, row of 128 elements or fewer
     - terms 0 and 1 of element ``e``
     - terms 2 and 3 of element ``e``
   * - two terms, row of up to 256 elements
     - terms 0 and 1 of element ``e``
     - terms 0 and 1 of element ``e + 128``
   * - one term
     - term 0 of element ``e``
     - term 0 of element ``e + 128``

A term that the beat does not hold is 0 under SUM, SUM_COEF and MEAN, which leaves the sum alone, and lies below (MAX) or above (MIN) every real term. Fold 2 forms the pair's triple. In a four-term beat, stage 1 joins the pair of lane ``e + 128`` behind the pair of lane ``e``. MAX and MIN fold to the larger or smaller term.

To keep one add per stage, every triple carries ``l - s`` and ``h - s`` as well. The compare ``l1 + s2 < l2`` is then ``l1 < l2 - s2``, which needs no add first, and the lane compares the running value ``a`` with ``l - s`` and ``h - s`` while it forms ``a + s``. The operand of a lane is 157 bits: ``s`` (27 bits, four terms of 25 bits), ``l`` and ``h`` (32 bits), ``l - s`` and ``h - s`` (33 bits).

A run's first term starts from the identity of the operation: 0 for the sums, the most negative value for MAX and the most positive for MIN, so MAX of all-negative terms gives the largest term. The term count of a beat is its number of terms.

The pipeline stalls only when a row write in the write stage is refused (``m_pw_ready`` low). Then every stage holds, and so do the RAM read registers, because every RAM read and write is qualified by the same advance signal.

Pair beats
~~~~~~~~~~

The lower eight cores serve the first destination of a pair beat and the upper eight cores the second, each with its own running-value select. The second destination starts from its first term when it has ``s_feat_pair_dst_first`` and from its partial row otherwise, because its previous run always came before the first run of the beat. One ``m_pr`` request with ``m_pr_pair`` reads both partial rows, the second into elements 128 to 255 of the answer, and the request waits while a write of either destination that needs a partial row is still ahead of the buffer. A row that the request reads but the beat does not need (the first row, or the second row of a destination that starts from its first term) is not used. The write stage writes both rows in one ``m_pw`` transfer. ``m_pw_mask`` bits 0 to 7 cover the first row and bits 8 to 15 the second, and ``m_pw_pair_final`` and ``m_pw_pair_count`` belong to the second.

A second run that does not end in the pair beat (``s_feat_pair_run_last`` low) goes on in the lower lanes. The next item continues it without ``run_first``, as the stream requires. While the pair beat is in the write stage, every lower core takes the sum of the upper core eight places above it as its own result. That value is written to its accumulator word, kept as the written word and passed on the result bypass, while the row write of the pair beat still carries the first run's sum. The pair beat writes no second row (``m_pw_pair`` low, ``m_pw_mask`` bits 8 to 15 clear) and no count for the second destination, and the running count takes the second run's count. The next item then finds the run in the accumulator of chunk 0 by the usual bypass rules, with no bubble. The partner's sum is a source of its own in the running-value select of each INT8 lane, registered once per lane like the other sources, so no select sits in series in front of the add.

The count RAM is split into two banks by the lowest bit of the destination, so the two destinations of a pair, which differ in that bit, read and write their counts in the same cycle. The count-base FIFO keeps both bases of a request. The row of a second run that ends in the pair beat lies in the upper lanes, where a following run cannot continue it, so the run after such a pair beat never continues in the accumulators. If it belongs to the same destination, it reads its row back from ``bw_pipe`` once the write has gone.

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

In INT8 back-to-back beats of the same destination with a row of 256 elements or fewer (one chunk) are applied one beat per cycle through the first bypass, which is up to four terms per cycle. In BF16 the adder needs three cycles, so an item that continues a chunk is held at the head of the queue while an item of the same accumulator word is in stage 1 or 2. The reorder window spaces the items of each word by three or more, so this hold is rare on rows of one and two chunks. Rows of three chunks or more space their own items. The word is enough because a new run never reads the accumulator before its first edge has written every chunk.

BF16 reorder window
~~~~~~~~~~~~~~~~~~~

A BF16 term of a row of 256 elements or fewer takes one or two chunk items, and a run of one destination alone would reach each adder only every third cycle. The reorder window in front of the queue therefore interleaves up to three destination runs of the same work unit. Every run keeps its edge order and the runs of one destination keep their order, so each destination still adds its terms in the summation order of the interface specification, and the rows are the same to the bit as without the window.

The window is sized for destinations of in-degree 8 with a self loop (nine terms) in one window of source rows:

.. list-table::
   :header-rows: 1

   * - Row
     - Items per term
     - Items per run
     - Runs that give every word a gap of three
     - First item of the last of those runs
     - Entries needed
   * - 128 elements
     - 1
     - 9
     - 3 (words A, B, C in turn)
     - 18
     - 19
   * - 256 elements
     - 2
     - 18
     - 2 (words A0, A1, B0, B1 in turn)
     - 18
     - 19

The window has 32 entries, so the input can run 13 items ahead of the 19 that the interleave needs and the read latency is covered. A third run of a two-chunk row would start at item 36 and does not fit, but two runs already space each word by four. Runs shorter than nine terms need fewer entries, and longer runs keep a word spaced once three of them are open.

An entry is 2,081 bits: the 2,048-bit chunk, the destination (10 bits), the coefficient (16 bits), the self flag, the chunk bit, ``chunk_last`` and the four run and destination flags. The 32 entries (66,592 bits) sit in one ``bw_ram_1r1w``, which maps to 33 register-file macros of 64 bits by 128 words, of which 32 words are used. The window holds the items of one work unit only, so the work-unit info is kept once in a register.

.. list-table::
   :header-rows: 1

   * - State in flip-flops
     - Bits
   * - work-unit info
     - 1,247
   * - output buffer, three items with their track
     - 6,249
   * - run starts, 32 x (6-bit entry, 10-bit destination, ``dst_first``)
     - 544
   * - run-end and term-end flag of every entry
     - 64
   * - three tracks (open, continuing, 6-bit entry, 10-bit destination)
     - 54
   * - pointers, last track, last run closed, read in flight, the wanted pointers of the last cycle
     - 78
   * - in ``bw_agg``: two more 24-bit term counts, the track in each queue entry, the short-row flag of the row write
     - 57

The window works as follows.

* An item of a BF16 layer with ``flen_in`` of 256 or less that is not a hub piece or a marker is written into the next entry. The entry of the first item of every run goes into a FIFO of run starts with the run's destination. Other items, markers included, pass straight through while the window is empty and wait while it holds items, so a work unit never shares the window with the next one.
* A track is a cursor into the window. The oldest run not yet opened takes a free track, unless a run of the same destination is still open.
* Each cycle one track is read, the first after the last track read whose next entry has arrived, and it moves on by one entry. The entry with ``run_last`` and ``chunk_last`` closes its track. A read goes into a three-item output buffer, so the read never waits for the ready of the queue.
* An entry is freed once every open track and the oldest run not yet opened have passed it. The free pointer follows those pointers a cycle late, which only frees entries later. The output buffer moves its items down on every pop, so the engine reads slot 0, a register.
* Track ``t`` and chunk ``c`` use accumulator word ``2t + c``, and each track keeps its own running term count. The stages carry this word in their chunk field, so the bypass and the hold compare words, and the row write takes the chunk back from bit 0 of the word. Items that pass straight through have track 0, so their word is their chunk.
* The engine continues a run in the accumulators when its destination is that of the last run to close (see the running-value table). Such a run takes the track of that run, so it finds the row in its words. It opens only while no other run is open, and no other run closes before its first term has left the window, because the engine judges the continuation again on every chunk item of that term.
* When the context of the work unit in the window is killed, the window empties in one cycle and drops the later items of that context at its input.

The window adds a two-way select on every field of the stream in front of the engine's input logic, and one gate from the engine's ready to ``s_feat_ready``, which is already formed by logic. Every interleaved item takes its running value through the BF16 bypass, so stage 2 of the BF16 lane was shortened as given under Pipeline. Both were timed by hand at the slow corner, outside the make targets, with inputs at 15% of the period and outputs due at half of it. ``bw_agg_reorder`` alone meets the clock with 275 ps to spare (worst path into its track state), with 32,484 cells of which 8,237 are registers. Its outputs to the engine arrive at up to 528 ps (22% of the period) against 353 ps for a registered port, so the engine's input logic behind the window has about 175 ps less than its budget assumed. In ``bw_agg_core`` alone the worst path into BF16 stage 2 went from -3.1 ps (the alignment behind the compare) to +125.5 ps (the MAX and MIN select), while the INT8 lane sums, which this change does not touch, missed by 54 to 132 ps from run to run. In ``bw_agg_float`` alone the new alignment missed by 59 ps until both shifted operands were kept apart from the select, and then met. The whole unit was not synthesized again.

Partial rows
~~~~~~~~~~~~

The partial row of a run is requested when the run's first edge enters the queue, so the read overlaps the items ahead of it. Whether a run needs a partial row is decided in stream order at the queue input with the same rule as at the head. Each chunk item of the first edge sends one ``m_pr`` request (``m_pr_first`` is 256 times the chunk in INT8 and 128 times the chunk in BF16) and enters the queue in the same cycle. At the head the item is held until its answer has arrived. An answer that arrives in the cycle of acceptance is enough, because it is written before the item reads it in stage 1.

A beat whose first term starts a run is the run's first item. The first request of a run waits while an item of the queue or of any stage still holds a write of the same destination. ``bw_pipe`` orders a read after every write it accepted in an earlier cycle, so the read returns the written row. The count RAM is read with the first request, and its output is placed one cycle later in an eight-entry FIFO of count bases, which the item takes when it is accepted. The answer comes three cycles after the request, so the base is always there before the item can be accepted. Because the destination's previous run belongs to the same work unit and has already left the queue, every read outstanding belongs to the work unit in the engine, and a kill of its context accounts for all of them. A flush empties the base FIFO with the partial-row buffer.

At most eight answers are outstanding or waiting. A slot is taken when the request is sent and freed when the item reads it in stage 1, which is about seven cycles later for INT8, so eight slots let a run start from a partial row in every cycle.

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

Throughput and size
-------------------

The engine takes one beat per cycle while no partial row is awaited and no row write is refused, also when every beat starts a run from a partial row. A beat is four places of 128 INT8 elements in two halves, so the rate follows how runs fill the places.

The target case has rows of 128 INT8 elements and runs of about nine terms (18,432 terms in 2,048 runs on the requirements' graph). Its arithmetic is as follows:

* A run starts at term 0 or term 2 of a beat, because the beat that ends one run can start the next one in its upper half. A run of ``n`` terms therefore takes ``ceil(n / 2)`` halves, and a half stays empty only at the end of a run of odd length. A run of nine terms takes five halves, which is 3.6 terms per cycle. With ``n`` spread evenly from 1 to 17 (in-degree 0 to 16 and a self loop), a run takes 9 + 9/17 = 9.53 places on average, which is 4 x 9 / 9.53 = 3.78 terms per beat.
* Without the second run that goes on, a run started at term 0 and took ``ceil(n / 4)`` beats, 3.0 terms per cycle at nine terms and 9 / (45 / 17) = 3.40 over the same spread.
* A run that continues across beats stays in the same accumulator word. The next beat reads the result of the beat ahead through the stage-2 bypass, and a continued second run through the swap, so back-to-back beats of one destination cost no bubble.
* A beat ends at most two runs, so it makes at most one ``m_pw`` transfer, and ``bw_pipe`` takes one per cycle. The count RAM banks are split by parity, and the two counts that one beat writes belong to destinations of unlike parity.
* With row writes refused in 10% of cycles, the engine stalls when a refused write is in the write stage. About 0.4 rows are written per cycle, so about 4% of cycles are lost, which gives about 3.6 terms per cycle on the dense case.

Runs from a partial row cost no cycles while the eight partial-row slots last. Short runs are bound by the two runs a beat can hold, so the sparse case, whose runs average about one term per window, stays near two terms per cycle.

The figures below are from ``make bench-agg`` (test ``test_gcn_rate``): 400 destinations of in-degree 0 to 16 with self loops, flen 128, SUM_COEF, every beat as full as its run allows and every pair beat that the rules allow, row writes refused in 10% of cycles. The test prints each figure and fails below the stated rate.

.. list-table::
   :header-rows: 1

   * - Case
     - Runs from a partial row
     - Stated rate (terms per cycle)
     - Measured
   * - dense: 2,048 sources, one window, 966 beats
     - 0
     - 3.0
     - 3.59
   * - two windows of 1,024 rows, 990 beats
     - 355
     - 1.8
     - 3.33
   * - sparse: 16,384 sources, windows of 2,048 rows, 1,394 beats
     - 1,642
     - 0.9
     - 2.41

Short runs are measured by test ``test_short_runs_rate`` of the same bench. Each of 400 destinations has exactly one or two sources in each of four windows of 2,048 rows, without self loops, so three runs in four start from a partial row. Row writes are never refused. The stated rate is one pair beat per cycle less a fifth for the drain at the end of the work unit.

.. list-table::
   :header-rows: 1

   * - flen
     - Terms per run
     - Runs from a partial row
     - Stated rate (terms per cycle)
     - Measured
   * - 64
     - 1
     - 1,200 of 1,600 runs in 800 beats
     - 1.6
     - 2.00
   * - 64
     - 2
     - 1,200 of 1,600 runs in 800 beats
     - 3.2
     - 4.00
   * - 128
     - 1
     - 1,200 of 1,600 runs in 800 beats
     - 1.6
     - 2.00
   * - 128
     - 2
     - 1,200 of 1,600 runs in 800 beats
     - 3.2
     - 4.00

``bw_pipe`` answers one partial read and takes one row write per cycle, and each may serve both destinations of a pair beat, so one beat of two runs per cycle is the limit for runs of one or two terms. In this test every beat is a pair, because the runs of a window go to consecutive destinations.

BF16 rows of one and two chunks take one chunk item per cycle once the reorder window holds three runs (two for rows of two chunks). The figures below are from ``make bench-agg`` (test ``test_bf16_rate``): 400 destinations with exactly eight sources each out of 2,048 and a self loop, SUM_COEF, one window and one work unit, no row write refused. Cycles are counted from the first item offered to the retire report, so the fill of the window and the drain of the engine are included. The test checks every row against the model and fails below the stated rate. Without the window the same test gave 0.36 and 0.69.

.. list-table::
   :header-rows: 1

   * - flen
     - Chunk items
     - Cycles
     - Stated rate (chunks per cycle)
     - Measured
   * - 128
     - 3,600
     - 3,639
     - 0.9
     - 0.989
   * - 256
     - 7,200
     - 7,228
     - 0.9
     - 0.996

The unit holds about 313,000 flip-flops. This is the earlier figure of about 181,000 plus about 99,000 counted from the register declarations that the fold added and 32,768 for the four more partial-row words of every core, not a synthesis report. About 97,000 are the fold itself (the beat register, two 25-bit terms, a 156-bit pair and a 157-bit operand per lane), because each stage of the fold must hold all 512 terms or 256 operands, and the queue grew by 8,400 bits for the wider beats. The rest is as before: the accumulator and partial-row words, which are under the wrapper's macro threshold of 4,096 bits per RAM, the queue of four 512-byte beats and the pipeline registers. Putting the accumulator and partial-row words into macros would need wider RAMs per core, which the engine does not use yet. The reorder window adds about 8,200 flip-flops and its RAM of 33 macros (see BF16 reorder window), and the register slice at the port two items of about 5,500 bits each, counted from its width.

Reduced size
------------

Every lane count of the engine follows ``BW_LANES`` of the size section of ``rtl/bw_defs.vh``, so the reduced build of ``syn/bw_size_reduced.vh`` keeps every stage, state machine and RAM wrapper at a quarter of the lanes. The figures elsewhere on this page are those of the full size.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
     - Full size
     - Reduced build
   * - cores of 16 INT8 and 8 BF16 lanes
     - ``BW_LANES / 16``
     - 16
     - 4
   * - INT8 chunk, BF16 chunk
     - ``BW_LANES`` and ``BW_LANES / 2`` elements
     - 256, 128
     - 64, 32
   * - chunk index (``s_feat_chunk``)
     - ``BW_AGG_CHUNK_W`` bits, up to 1,024 elements a row
     - 3
     - 5
   * - accumulator words per core
     - ``2 ** BW_AGG_CHUNK_W``
     - 8
     - 32
   * - carry words per core and half
     - ``8 * 2 ** (BW_AGG_CHUNK_W - 1)``
     - 32
     - 128
   * - four-term beats, two-term beats
     - rows up to ``BW_LANES / 2`` and ``BW_LANES`` INT8 elements
     - 128, 256
     - 32, 64
   * - pair beats
     - rows of 1, 2, 4 ... granules up to ``BW_LANES / 32``
     - 1 to 8
     - 1 and 2
   * - granules of a row write (``m_pw_mask``)
     - ``BW_LANES / 16``
     - 16
     - 4
   * - rows of the BF16 reorder window
     - up to two BF16 chunks, ``BW_LANES`` elements
     - 256
     - 64
   * - partial rows in flight or waiting
     - ``BW_AGG_PARTIAL_SLOTS``
     - 8
     - 4

A pair beat keeps its second row in the upper half of the lanes and the upper half of ``m_pw_mask``, as at full size. ``m_pr_first`` and ``m_pw_first`` are the chunk times the chunk length of the format. At the reduced size the accumulator and carry RAMs of a core exceed 4,096 bits and map to register-file macros, while the partial-row RAM (4 words of 512 bits) stays in flip-flops. Four partial-row slots let a run start from a partial row only every other cycle or so, which costs rate but no function. The rates of Throughput and size were measured at full size only. ``make pnr UNIT=bw_agg`` lays out the reduced build, and the layout guide gives its figures.

Not built
---------

* Two runs that stream side by side, one in each half of the lanes. The engine keeps one running destination in the lower lanes and lets the second run of a pair beat move into them when it goes on, which packs runs at half-beat granularity but keeps one run in flight at a time. The target case reaches its rate this way (see Throughput and size). Runs of one or two terms stay at two runs per beat.
* Beats of four destinations. A pair beat holds two, so rows of 64 elements or fewer, whose four runs would fit the 256 lanes, still take two runs per beat. Four destinations would need the fold to keep the terms of each lane apart and ``bw_pipe`` to take four rows per access.
* Pair beats of rows whose padded length is not 16, 32, 64 or 128 elements (for example 100). Their rows can share banks of the aggregation buffer, and ``bw_pipe`` has no way to split such an access.
* Two elements per lane on rows longer than 256 INT8 elements. Such rows still take one 256-element chunk per cycle.
* The swap of a continued second run adds a path from every upper core's lane sums into the lane adders of the lower core eight places below it. ``make synth UNIT=bw_agg_core`` reads -125.7 ps of worst setup slack on 210 endpoints, all from the ``partner_sum`` input, where the same target read -53.8 ps on 27 endpoints before the swap. The unit budget treats ``partner_sum`` as an input from another block. Keeping each run in the half where it started, with the fold routing the operands instead of the cores moving the sums, would remove the path and was not built.
* BF16 interleave across work units. The reorder window holds the items of one work unit and empties before the marker passes, so each work unit starts with one run open and ends with a drain. Together with the engine drain at the marker these cost 39 and 28 cycles of the two work units of ``test_bf16_rate``. A hub piece has one destination and still runs its float lanes at a third of the rate.
* ``make synth UNIT=bw_agg_core`` and ``make synth UNIT=bw_agg_fold`` time a core and the fold alone, with the ports between them budgeted as registered. The known issues give their figures before and after the select copies and the fold change. ``make synth UNIT=bw_agg`` times the whole unit. Its worst paths run from ``s_pr_valid``, which ``bw_pipe`` forms from logic and which therefore arrives at half of the period there, into the count RAMs and idle flags, and from the select copies into the INT8 lane sums.

Verification
------------

The unit bench ``dv/units/agg`` runs ``bw_agg`` together with ``bw_pipe`` (top ``bw_agg_tb``) with its bound checkers (engine, queue and reorder window), against an independent NumPy computation of the interface specification's arithmetic (integer arithmetic for INT8, binary32 with flushing for BF16). The bench plays ``bw_edge``, ``bw_gather`` and ``bw_comb``. It cuts intervals into work units and hub pieces, forms windows of source rows, packs the terms of each run into beats of a random size up to the limit, makes half of the allowed pair beats (all of them in the rate tests), holds row writes back at random to stall the engine, and reads every row back through ``s_cr``. You run it with ``make test``, which runs it as bench ``agg`` on the simulator and under Verilator, and the BF16 lane alone as bench ``agg_float``. Bench ``agg_reduced`` builds the same testbench with ``BW_SIZE_REDUCED`` and runs the 13 tests whose rows fit a half of the reduced ``bw_pipe`` (see its ``_TESTS`` list in ``dv/units/agg/bench.mk``); the model takes the lane count from the plusargs ``agg_lanes`` and ``pipe_elems``. If you change the stage count of either lane, the bypass selection and the BF16 hold must change with it.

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
   * - ``test_fold_saturation``
     - SUM_COEF, SUM and MEAN on beats of four and two terms whose sums cross both saturation bounds inside a beat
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
   * - ``test_bf16_rate``
     - the BF16 rates above, every row checked
   * - ``test_bf16_interleave``
     - BF16 rows of 17 to 256 elements under every reduction over windows of 1 to 64 rows, so interleaved runs continue on their track and read partial rows, with gaps and write stalls; it fails unless a run was continued and three runs were open
   * - ``test_bf16_reset_in_window``
     - reset while the reorder window holds BF16 runs, then a BF16 item offered in the first cycle after reset
   * - ``test_gcn_rate``
     - the rates above, every row checked
   * - ``test_short_runs_rate``
     - runs of one and two terms at flen 64 and 128 in pair beats, every row checked
   * - ``test_small_layers``
     - six layers that fit a half of the reduced build (INT8 pair beats at flen 20, flen 60, 150 with a hub and 330, BF16 flen 40 and 100 with a hub), with gaps and write stalls
   * - ``test_random_layers``
     - eight layers of random format, reduction, row length (1 to 1,024), window height, work-unit cap, hubs, gaps and stalls; the seed is the plusarg ``agg_seed`` (31 by default)
   * - ``test_lane_random`` (``agg_float``)
     - 6,000 random and special products, sums, MAX and MIN through one BF16 lane
   * - ``test_lane_cancellation`` (``agg_float``)
     - 4,000 sums whose operands nearly cancel at equal and adjacent exponents, ties and tiny results, through one BF16 lane
