bw_cmd
======

The command unit turns each open context's ring of descriptors into work units and decides which context's work unit goes to ``bw_edge`` next. It has three parts. The ring fetcher reads and validates descriptors and keeps one current layer per context. The planner streams the layer's colptr array and cuts the layer into work units, which wait in a small queue per context. The scheduler picks among the queues by weighted deficit round-robin, opens and closes intervals, and holds each context's next layer at the barrier until the previous layer completes.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``BW_GATHER_SLOTS`` is a multiple of 4, ``BW_EDGE_COLUMNS`` is at most ``BW_VMAX`` and ``BW_PIPE_HALF_GRANULES`` is a power of two. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bw_cmd.v``
     - top, work-unit info assembly, fault reporting, busy and idle
   * - ``bw_cmd_ring.v``
     - ring heads and tails, descriptor reads, two check lanes, current descriptor per context
   * - ``bw_cmd_check.v``
     - the validation table as combinational checks
   * - ``bw_cmd_plan.v``
     - planner context pick and saved state, layer set-up steps, vertex stream
   * - ``bw_cmd_plan_fetch.v``
     - colptr block slots, their read pick and read register, the colptr buffer RAMs
   * - ``bw_cmd_plan_layer.v``
     - layer factors, the two dividers, the layer's cap, keep threshold and combination limit
   * - ``bw_cmd_plan_cut.v``
     - work-unit cutting, hub pieces, the emitted queue entry and its read ranges
   * - ``bw_cmd_plan_est.v``
     - estimate, span and push stages, queues of four entries per context
   * - ``bw_cmd_vmax.v``
     - shift-subtract divider for ``V_MAX``
   * - ``bw_cmd_div.v``
     - restoring divider for the terms that fit the read bucket
   * - ``bw_cmd_sched.v``
     - deficit round-robin, turns, intervals, layer barrier, dispatch register
   * - ``bw_cmd_wu.vh``
     - layout of a queue entry between planner and scheduler

Ring fetch and validation
-------------------------

A context fetches while it is open, not killed, has no fault of its own, holds no current descriptor, and its head differs from its tail. The doorbell (``db_valid``) sets the tail. Each fetch is a one-beat read of the graph window at ``RING_BASE + 64 * index`` on the ring lane, tagged with the ring index. Requests of the eight contexts are picked round-robin into one request register, and every context has at most one descriptor read outstanding.

Each response port has its own check lane: the beat is captured, checked in the next cycle and applied in the cycle after. The checks follow the order of the validation table of the interface specification, so the first failing check sets the code. A failing descriptor faults its context with the descriptor's bus address (``WIN_BASE * 64`` of the graph window plus the ring offset), and the context stops fetching until ``ctx_kill`` or a close clears it.

A descriptor with ``mlp_next`` is checked as the first of a pair: the next ring entry must already be posted when the first is checked, and the first must have ``readout`` clear and ``flen_out`` equal to ``hidden``. The second entry is then fetched and checked with the same table, and its pair checks (``chained`` set, ``mlp_next`` and ``readout`` clear, same ``nv`` and ``fmt``, ``flen_in`` equal to the first's ``hidden``) fault ``DESC_CHAIN`` with the first descriptor's address. Its own reserved, code, alignment and range checks fault with its own address. When the pair passes, the head moves past both and the pair counts as one layer. The second descriptor is kept beside the first and travels in ``BW_WUI_DESC2`` of every work unit of the layer. A layer without ``mlp_next`` carries zero there.

A passing descriptor becomes the context's current layer, with the ring index of its (first) descriptor and the context's layer sequence number. The sequence starts at 0 when the context opens and counts layers modulo 256. The current descriptor is released when the layer's last work unit is dispatched, and only then is the next descriptor fetched. Fetch, checks and planning of the next layer therefore overlap the tail of the current layer, which the barrier makes it wait for anyway.

Planner
-------

The planner serves one context at a time. It picks a context round-robin among those that have a new layer to start, or room in their queue and data to work on, restores that context's saved state, runs until the queue is full or the data runs out, and saves the state again. A switch costs three cycles.

Layer start
~~~~~~~~~~~

At layer start the planner latches ``WU_CAP`` (values below 2 act as 2, and values above ``floor(2048 / ceil(L / 256))`` act as that where ``L`` is over 256), the aggregation factor ``ceil(L / 256)`` with ``L = flen_in * esize``, the combination factor ``ceil(flen_out / 64) * flen_in`` (four times that for BF16), the beats ``P`` that one input row can touch and ``V_MAX``. ``P`` is ``ceil(L / 64)``, plus one when ``L`` modulo 64 is neither zero nor a power of two, which the planner finds by ANDing the low six bits of ``L`` with themselves less one. Two dividers run at once and are shared by all contexts. The first computes ``V_MAX = min(1024, floor(8192 / g))`` with ``g = ceil(flen_in / 16) + ceil(hidden / 16)`` in 14 cycles, which equals the specification's formula because both row lengths are padded to 16 elements. The second computes the terms that fit the read bucket, ``floor((64 * depth - 1349) / (64 * P + 6))``, in 22 cycles. The end of the colptr array is summed in the cycle after the descriptor is selected. Three more steps then set the layer's cap (the read-bucket limit for a read-limited context, never below 2, and never below ``samples + 1`` for a sampled layer), multiply out the combination limit (the aggregation estimate of ``cap`` terms) and the keep threshold of the scheduler (see `Read reservation`_) from operands registered in the step before, one multiply per step, so a layer starts about 26 cycles after its descriptor.

Colptr stream
~~~~~~~~~~~~~

Each context has four block slots of 128 bytes, filled by reads on the plan lane. A block read is two beats when both 64-byte halves overlap the colptr array and one beat otherwise, so a layer never reads outside ``colptr .. colptr + 4 * nv + 3`` rounded to 64 bytes. The slot data sits in two 64 x 512-bit RAMs, one per response port, because both ports can deliver a beat in the same cycle. Beats may return in any order. A slot is ready when all its beats have arrived.

The planner takes one entry per cycle from the current beat, with two idle cycles at each new beat. An entry below its predecessor faults the context with ``COLPTR`` and the entry's bus address, and planning of that context stops. Under ``sampled`` no colptr is read: every vertex has ``samples`` slots, and ``FIRST_EDGE`` and ``NUM_EDGE`` count sample slots from ``samples * v``.

Work units
~~~~~~~~~~

A vertex has ``terms = degree + self_loop`` (``samples + self_loop`` when sampled). Vertices are added in order to the open work unit. The open work unit is emitted before a vertex when one of these holds:

* the vertex would take the work unit past the cap,
* the vertex is a hub (more than the cap),
* the vertex starts a new group of 32 vertices and the unit's combination estimate with that group would pass the combination limit,
* the context is read-limited and the unit already holds 64 vertices,
* the vertex starts a new cell of ``V_MAX`` vertices.

The combination test adds the layer's combination factor to a running sum at every 32nd vertex, so no multiply sits in the vertex loop. The 64-vertex limit of a read-limited context bounds the colptr and selfcoef bytes, so the cap alone keeps the read bound within the bucket.

Cells are counted from vertex 0, so no work unit crosses a multiple of ``V_MAX``, and none has more than 1,024 vertices. The work unit that ends at the last vertex is emitted with ``LAYER_LAST``.

A hub is emitted alone, as pieces of ``cap - 1`` real edges (the last piece takes the rest). Every piece has one vertex, ``HUB`` set, ``HUB_FIRST`` on the first and ``HUB_LAST`` on the last. ``END_VERTEX`` is the hub vertex on every piece but the last and the vertex plus one on the last, so the hub's row belongs to the interval of its last piece. An interval that opens and closes on pieces before the last therefore has ``END_VERTEX`` equal to ``IV_BASE`` and no rows, and ``bw_comb`` releases its half without combining it.

Three pipeline stages after the cut compute the estimates and the read bound. The aggregation estimate is ``terms`` times the layer's factor ``ceil(L / 256)`` in both formats, as in the interface specification. The planner cannot tell which hub piece holds the self edge, so every piece of a hub with ``self_loop`` is estimated with one extra term. The combination estimate is ``ceil(vertices / 32)`` times the layer's combination factor. The charge is the larger of the two, and ``AGG_BOUND`` is set when the aggregation estimate is at least the combination estimate. The first stage also forms the first and last byte of the colptr, rowidx (sidx), coef and selfcoef ranges that ``bw_edge`` will fetch, the second turns them into beat counts and multiplies ``terms * P``, and the third adds them into the bound ``RD_BEATS`` and its need ``min(RD_BEATS + 8, depth)``. The entry then enters the context's queue of four entries.

Scheduler
---------

The scheduler gives one context at a time a turn. A turn starts in three pipelined cycles:

1. A rotating priority pick over the eight contexts chooses the next eligible one after the previous turn. A context is eligible when its queue is not empty, its read bucket holds its queue head's need (or it has no read rate), it has no write debt, it is not cleared, it is not held by its in-flight limit, it does not wait for a half of its own (see `Intervals and halves`_), and its queue head is not the first work unit of a layer while the previous layer is outstanding.
2. The context's deficit is copied into a working register, and its credit ``WEIGHT * QUANTUM`` is taken (a weight of 0 acts as 1), together with the corrections collected for the context. The credit to add is zero when the deficit is positive. Every context's credit is kept in a register that follows the weight and quantum registers one cycle later.
3. The corrections and the credit are added in the working register. A turn that ended with credit left (debt or the in-flight limit) therefore gets no new credit, and no turn starts with more than one turn's credit.

During the turn the deficit lives in the working register, which is one bit wider than a saved deficit, and it is written back, saturated at the 28-bit limits, in the cycle after the turn ends. The charge of the turn's queue head is also registered. A load therefore uses the charge of the head seen in the previous cycle, and the same context cannot load again in the cycle after a load, so a context dispatches at most one work unit every two cycles. The head seen in the previous cycle is always the head that is loaded, because a load needs the queue to have shown a head and not popped it in the previous cycle, and a queue changes its head only when it is popped or cleared. Both registers keep the queue and context multiplexers out of the deficit arithmetic at 425 MHz.

During the turn the head of the context's queue is loaded into the dispatch register whenever the deficit is positive, the context is not held by its in-flight limit, its read bucket holds the head's need or beats are held for its open interval (see `Read reservation`_), and the register is empty or being taken. The charge is subtracted at that load. The turn ends after a load that leaves the deficit at or below zero while another context is eligible, reaches the in-flight limit while another context is eligible, finds the context in write debt, leaves a read-limited context short of its keep threshold, or carries ``LAYER_LAST``. A turn that starts with a deficit at or below zero, whose head cannot be reserved while no interval is open, or whose context waits for a half of its own, ends without a dispatch. If the layer ends with a positive deficit, the deficit is cleared, because the context is no longer backlogged at the barrier. A positive deficit is also cleared when a read-limited turn ends short of its keep threshold, or closes its interval because a cut is pending while another context is eligible, because the context then waits for its bucket and is not backlogged either (see `Shares of read-limited contexts`_).

When the deficit drops to zero or below and no other context is eligible, the next round would give the turn straight back to the same context. The scheduler then adds the context's credit at once, once per cycle until the deficit is positive, and the turn and its interval go on. A single tenant therefore fills whole ``V_MAX`` cells. Pending corrections still wait for the context's next regular turn start.

While the layer still has work units to come, a turn waits for the planner when the queue is momentarily empty. This keeps the interval open and the turn's credit in use. You should note that the time the turn waits counts against the other contexts in cycles, though not in charge.

Retire reports (``s_retire_*``) with ``AGG_BOUND`` and ``cycles`` above twice ``est`` add ``2 * est - cycles`` to a per-context correction, which enters the deficit at the context's next turn start. Other reports leave the charge at the estimate, and reports of a cleared context are dropped. A unit's whole charge therefore rises smoothly from its estimate once it takes more than twice the estimate. The rule before charged a unit of at least twice its estimate its whole measured time, ``cycles - est`` more than one just below, and that step cost context 5 of the top-level fairness run about 3.6 units' worth of deficit when three of its units took just over twice their estimate while ``bw_gather`` had no row ready. In the fairness run of ``make bench-top_targets`` before the merged gather path, the aggregation took 8% to 33% longer than the estimate on average, depending on the context, and no unit took twice its estimate. Contexts of weight 1 were stretched most, because each of their turns opens an interval of one work unit whose reads start at its dispatch, while a weight-4 context's reads overlap the aggregation of its earlier units in the same turn. When every stretch was charged, the weight-1 contexts lost up to 7.6% of their share (see the table in `Wait bound and share error`_).

In-flight limit
~~~~~~~~~~~~~~~

Aggregation runs in dispatch order, so the engine time that a dispatched work unit still owes is committed ahead of every later context. The scheduler counts, per context, the work units in flight, the sum of their charges and the sum of the halves of their aggregation estimates once their row pass has finished, and subtracts what the engine has already done of the one it is working on. A work unit is in flight from its load into the dispatch register until its retire report, which returns its charge (``BW_WUI_CHARGE`` of the retired unit's info) and its aggregation estimate. The engine's progress comes from ``bw_agg`` and the end of each row pass from ``bw_edge``:

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``s_progress_ctx``
     - context of the work unit in the engine
   * - ``s_progress_done``
     - aggregation done of that work unit in estimate cycles: the terms of every item taken, one per 256-byte chunk, held at the unit's charge, and zero from the cycle its retire report is driven until the next unit's first item is taken
   * - ``s_rows_valid``
     - the row pass of a work unit has finished (``m_rows_valid`` of ``bw_edge``)
   * - ``s_rows_info``
     - that work unit's info

A report of an INT8 layer whose ``flen_in`` pads to 16, 32, 64 or 128 elements (1 to 32, 49 to 64, 113 to 128) and whose ``nv`` is at most the window height (2,048, or 1,024 for ``flen_in`` of 113 to 127) is registered with its context and ``floor(AGG_EST / 2)``, and adds that half to the context's sum while the context has work in flight. A retire takes ``floor(est / 2)`` out of the sum, down to zero, and the sum is cleared when the context has nothing left in flight. The owed time is the charge in flight less the sum of halves and less ``s_progress_done`` when ``s_progress_ctx`` names the context, counted as ``ceil(s_progress_done / 2)`` while the sum is above zero, and never below zero. The progress is registered once at the input and the owed time once more, so a load, a retire or a step of progress reaches the owed time two cycles later, and a row-pass report three. That is safe, because a context loads at most once every two cycles (see `Scheduler`_), so the next load of a turn always sees the previous one, and a late retire or progress step only holds a context a little longer. A context is held while it has two or more work units in flight and owes at least its limit:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - in-flight limit
     - ``max(WEIGHT * QUANTUM, 4096)`` cycles of owed engine time
   * - work units always allowed in flight
     - 2
   * - most engine time owed per context
     - limit plus two charges, or three charges if that is more

A held context is not eligible. A held context in its turn keeps the turn and its open interval while no other context is eligible, so a tenant running alone still fills whole ``V_MAX`` cells. Once another context is eligible, the held turn loads one more work unit, which closes the interval and ends the turn, because an interval can only be closed by a work unit. The floor of 4,096 cycles (parameter ``LOOKAHEAD``) keeps enough work ahead of the engine to cover the edge and feature fetch of the next work unit when ``QUANTUM`` is small. Two work units are always allowed, so hub pieces of ``WU_CAP`` terms still overlap their fetch with the engine. Every count and the owed time are cleared with the context.

Target layer
~~~~~~~~~~~~

The port-utilization target runs one context of weight 1 with ``QUANTUM`` 1,024 and ``WU_CAP`` 4,096 on 2,048 vertices of in-degree 8, with self loops under ``SUM_COEF`` and 128 INT8 features in and out. Every vertex has 9 terms, the aggregation factor is ``ceil(128 / 256)`` = 1, ``P`` is 2 beats, ``V_MAX`` is 1,024 and the in-flight limit is ``max(1,024, 4,096)`` = 4,096 cycles. The planner cuts each cell of 1,024 vertices into three work units. The feature beats below are the rows that each unit is the first of its interval to read, counted on the graph of ``test_port_utilization``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Vertices
     - Terms
     - Aggregation estimate
     - Combination estimate
     - Charge
     - Bound ``B`` (beats)
     - New feature beats
     - Edge beats
   * - 1 (interval 1)
     - 0 to 454
     - 4,095
     - 4,095
     - 3,840
     - 4,095
     - 8,576
     - 3,552
     - 386
   * - 2
     - 455 to 909
     - 4,095
     - 4,095
     - 3,840
     - 4,095
     - 8,577
     - 496
     - 387
   * - 3
     - 910 to 1,023
     - 1,026
     - 1,026
     - 1,024
     - 1,026
     - 2,151
     - 18
     - 99
   * - 4 (interval 2)
     - 1,024 to 1,478
     - 4,095
     - 4,095
     - 3,840
     - 4,095
     - 8,576
     - 3,578
     - 386

Units 5 and 6 repeat units 2 and 3 (462 and 12 new feature beats). Nearly all of an interval's rows are read by its first unit, and its second and third units aggregate hits.

The engine cannot start a work unit before all its rows have been requested, because its sources fall in one window of 2,048 rows and ``bw_gather`` releases a window's edges only once the window's rows have decided. ``bw_edge`` makes the row pass of one unit after another in dispatch order, and a unit's first row comes out only after its window has been scanned. A probe of ``test_port_utilization`` on the design before the row-pass report (``make bench-top_targets``, dispatch, end of row pass and retire of every unit) gave these cycles:

.. list-table::
   :header-rows: 1

   * - Unit
     - Dispatched
     - Row pass finished
     - Retired
     - Engine cycles
   * - 1
     - 1,251
     - 4,263
     - 5,666
     - 1,376
   * - 2
     - 2,066
     - 5,654
     - 7,044
     - 1,378
   * - 3
     - 5,663
     - 6,417
     - 7,395
     - 351
   * - 4
     - 6,015
     - 9,292
     - 10,707
     - 1,378
   * - 5
     - 7,392
     - 10,418
     - 12,089
     - 1,382
   * - 6
     - 10,704
     - 11,458
     - 12,438
     - 349

Feature reads ran from cycle 2,639 to 11,611, and both ports were nearly full from 2,500 to 4,500 and from 7,250 to 9,500. Between those spans the row passes of units 2 and 3 (5,121 terms, 514 new feature beats) took about 2,150 cycles, and unit 4 then scanned its window for about 830 cycles before its first row came out. Units 5 and 6 leave the same kind of gap at the end of the layer. The engine takes about three terms per cycle on rows that hit, so it finishes each unit soon after the unit's row pass, and with whole charges the owed time falls only as the engine works. Unit 3 was therefore loaded as unit 1 finished, nine cycles after unit 2's row pass ended, and unit 6 about 290 cycles after unit 5's, and each had its graph still to fetch when the row pass reached it.

From the end of its row pass, a unit on this layer counts ``floor(4,095 / 2)`` = 2,047 (unit 3 counts 513), and the engine's progress on it counts half. Worked from the cycles above, the loads go as follows:

.. list-table::
   :header-rows: 1

   * - Load
     - When
     - Owed after the load (cycles)
   * - units 1 and 2
     - at the start
     - 8,190
   * - unit 3
     - the row pass of unit 2 finishes, with unit 1 a few terms from its end (owed about 2,060)
     - about 3,090
   * - unit 4
     - two cycles later
     - about 7,180
   * - unit 5
     - unit 2 has retired and unit 3 has applied its last term (owed 4,608 less half of 1,026)
     - 8,190
   * - unit 6
     - the row pass of unit 5 finishes while unit 4 runs (owed 8,190 less 4,094 less half the progress)
     - below 5,122

Unit 4 is loaded about 350 cycles earlier and unit 6 about 280 cycles earlier than before. Unit 3 is not, because its row pass waits for its graph beats either way, so the row passes of units 3 and 4 move only about 120 cycles. The span then shrinks from 8,973 to about 8,560 cycles, about 0.56 of the two ports. ``make bench-top_targets`` measured 0.562 (``test_port_utilization``), against 0.530 before, with unit 4 loaded at cycle 5,663, unit 6 at 10,183 and the last feature beat at 11,091 (span 8,453), and 0.313 at ``flen_in`` 16 (``test_port_utilization_flen_16``) against 0.301. A scheduler that always had the next unit fetched when the row pass reaches it would start units 3 and 6 about 400 and 700 cycles earlier, about 0.62. The target needs the span below 9,509 / 1.7 = 5,594 cycles, so the rows of unit 4 must be requested while units 2 and 3 are scanned. That lies in the row pass of ``bw_edge``, not in the dispatch order.

The aggressor of ``test_victim_slowdown`` runs hubs of 6,000 in-edges over 2,000 rows, cut into a piece of 4,095 real edges plus the self edge (charge 4,096) and a piece of 1,906 (charge 1,906 or 1,907). A piece starts in the engine only after its row pass, so once two pieces ``P1`` and ``P2`` of 4,096 are in flight and both have reported, the owed time is ``8,192 - 4,096 - ceil(p / 2)``, and a third piece is loaded as soon as ``P1`` has applied one term. Whole charges loaded it only when ``P1`` had applied every term. After a second piece of 1,906, ``P1`` alone reporting leaves ``6,002 - 2,048`` = 3,954 owed, so the next hub's first piece is loaded at that report, before ``P1`` starts. The rule therefore lets up to about 4,100 more terms of estimate stand ahead of a newcomer than whole charges did, all of them counted at half. In real cycles ``P1`` runs on resident rows of one destination in beats of up to four terms (about 1,400 cycles in the probe above), and the third piece must still make its row pass of about as many misses (1,776 row reads for unit 1 of the target layer) before the engine can start it. The victim's first work unit is dispatched about 670 cycles after it is posted, before any piece of the aggressor has finished its row pass, so the test does not exercise this case. It is listed under `Not done`_.

A limit that allows one interval and one unit ahead (12,288 cycles) would not reach the figure either, because the row passes would still run one unit after another, and it would admit a third hub piece ahead of a newcomer at once (see below). The other route keeps the limit and fetches the graph and the rows of the next units of an open interval before they are dispatched, without committing their edges to the engine. That lies in ``bw_edge`` and is not built.

Raising the floor would not do the same. The hub pieces of the aggressor in ``test_victim_slowdown`` are charged 4,096 cycles each. Two pieces owe 8,192 cycles, and the third is loaded only once the first has applied every term and the second has started, which is about where the limit on charges loaded it. A floor of 8,192 cycles would admit the third piece at once, a whole 4,096 cycles more ahead of the victim.

Before the limit, a context running alone received its credit again at every load and filled all eight edge slots. In a probe of the victim test (dispatch and retire times per context), the aggressor's hub pieces put about 25,000 cycles of aggregation ahead of the victim's single work unit, and the victim's turn also waited for an edge slot and for the dispatch register. Both rows below were run on the same sources except for the scheduler, with ``make bench-top_targets`` (test ``test_victim_slowdown``, victim of 400 vertices and aggressor with four hubs of 6,000 in-edges, both of weight 4, ``QUANTUM`` 1,024 and ``WU_CAP`` 4,096).

.. list-table::
   :header-rows: 1

   * - Scheduler
     - Victim alone, cycles
     - Victim with aggressor, cycles
     - Ratio (limit 2.2)
   * - without the in-flight limit
     - 7,916
     - 34,332
     - 4.34
   * - with the in-flight limit
     - 7,916
     - 16,028
     - 2.02
   * - this design (merged gather path, halves after the row pass)
     - 4,931
     - 7,292
     - 1.48

A probe that repeats the test with the limit (dispatch and retire times per context) showed the victim's work unit dispatched about 670 cycles after the victim was posted, behind 6,713 cycles of aggressor estimate: one hub piece of 4,096, the last piece of that hub and one small work unit.

Read reservation
~~~~~~~~~~~~~~~~

``bw_marb`` reports the free beats of every context's read bucket (``rd_avail``, 20 bits signed, registered). A load of a context with a read rate needs ``rd_avail`` less the reservation of the load in the previous cycle to be at least the head's need. The previous load's reservation is subtracted because ``rd_avail`` shows a reservation two cycles after its load. The load sends ``RD_BEATS`` on ``m_resv_*`` in the next cycle.

The scheduler also keeps, per context, the sum of ``RD_BEATS`` over the work units in flight, with the retired unit's bound taken from ``BW_WUI_RD_BEATS``. A retire report leaves the sum in the next cycle, and the scheduler sends the sum on ``m_refund_*`` one cycle after that, saturated to 20 bits, from a register of the retire's context, so the report ports stay off the refund sum. ``bw_marb`` cuts the context's reserved beats to it. The sum is cleared with the context. A load enters the sum one cycle after the load, from the register that reports it on ``m_resv_*``, to keep the dispatch decision out of the sum. The refund therefore leaves out a load reported in its own cycle, and ``bw_marb`` adds that reservation after the cut, so the reserved beats come out the same. Until the refund arrives the reserved beats are higher than the sum, which only delays the context's next dispatch.

A load of a read-limited context that leaves fewer beats than the layer's keep threshold ``K`` (``RD_KEEP``, the need of the largest work unit the layer can have), free and held together, carries ``IV_CLOSE`` and ends the turn. A load that leaves the interval open holds ``K`` beats for the next work unit. The first such load of an interval reports ``RD_BEATS + K`` on ``m_resv_*``, and the scheduler keeps the held beats in ``hold_beats_reg`` and in the context's sum of reserved beats, so a retire report's refund leaves them reserved. The next work unit of the interval is loaded from the held beats without the test of ``rd_avail``. It stays open only when ``rd_avail`` still covers its own bound, so the held beats carry over unchanged, and otherwise it closes the interval. The load that closes the interval marks a cut. In the first cycle after it without a retire to refund, the scheduler sends the context's sum of reserved beats less the held beats on ``m_refund_*``, and ``bw_marb`` cuts the reserved beats to it. The held beats then return to the free beats, and the context's own descriptor, colptr and weight reads, which cannot take held beats, go on.

Held beats belong to the context in its turn and are dropped with its open interval (also when the turn ends without a load) and with a kill. A turn whose head cannot be reserved and that has no interval open ends without a dispatch.

A load that would close an interval for want of beats leaves it open instead when no other context is eligible and the interval still has no rows (``END_VERTEX`` of the load equals the interval base, so the interval holds only hub pieces before the last). Such a load drops the held beats, which are cut as after a close, and holds none, so the next load of the interval waits in the turn for ``rd_avail`` to cover its need. A hold is not taken while a cut is pending, and a load that finds a cut pending while another context is eligible closes the interval, so a cut is never overwritten and the turn never waits with an interval open for that reason. Once another context is eligible, the next load closes the interval by the keep rule.

Without this, a context alone on a hub at ``WU_CAP`` 16 would close an interval after every three pieces, because a piece of 15 BF16 rows of ``flen_in`` 100 has a bound of 61 or 62 beats and ``K`` is 87 of a depth of 256. With a write or read rate it then waits for its own half (see `Intervals and halves`_), so each interval goes through the whole pipeline before the next one opens. Release probe seed 127 showed this in its last 31,000 cycles, when the bound counted five beats per row of this layer and an interval closed after every one or two pieces, with the context alone and pieces dispatched two at a time about every 700 cycles on ports of up to 381 cycles of latency. Before that, with six contexts running, the same context was eligible but waited for its turn most of the time, because every turn of a read-limited context of this shape ends after one or two pieces (the keep rule) while the other contexts' turns run their whole credit. A trace of the seed counted about 51,800 of the first 100,000 cycles eligible without a turn and about 36,600 waiting for its own half, most of the latter after cycle 60,000.

Completion bound of a read-limited layer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests bound the time of a read-limited layer that runs alone by its rates. A work unit is dispatched once the free beats reach its need ``n = min(B + 8, depth)``, and the free beats rise by ``rate`` every 16 cycles while they are below the level. Descriptor, weight and bias reads are not reserved and take their beats from the level as they issue: one descriptor beat, ``ceil(flen_in * flen_out * esize / 64)`` weight beats and ``ceil(4 * flen_out / 64)`` bias beats. If every beat a layer may reserve or read had to come from the refill, the bucket would admit the whole layer after

.. code-block:: text

   R = max(0, sum(n) + other reads - depth) * 16 / rate

cycles, the first ``depth`` beats being in the full bucket at the doorbell. The layer itself cannot finish faster than on an unlimited context, so the bound is its solo time there plus ``R``. A unit whose rows hit returns its unused beats at its retire, so a layer is within the bound unless dispatch waits on something other than its bucket, such as a half of its own or turns of other contexts. The tests cut the layer into work units as the interface specification does (cap, 64 vertices, combination groups, ``V_MAX`` cells and hub pieces) to form ``sum(n)``.

.. list-table::
   :header-rows: 1

   * - Test (``make test``, ``top_release``)
     - Shape
     - Bound
   * - ``test_reopened_limited_hub_pieces``
     - rate 8, depth 256, write rate 8, ``WU_CAP`` 16, aborted and reopened beside two running contexts, then a BF16 MAX layer of 46 vertices with two hubs of 1,100 in-edges, ``flen_in`` 100, on the port timing of release probe seed 127
     - solo time plus ``R``
   * - ``test_example_context_rows_miss``
     - the requirements' context (rate 8, depth 512), an INT8 ``SUM_COEF`` layer of ``flen_in`` 500 with self loops whose rows are each read once, on a fixed 170-cycle memory
     - solo time plus ``R``

Intervals and halves
~~~~~~~~~~~~~~~~~~~~

At most one interval is open, and it belongs to the context in its turn. The first load after a close is ``IV_FIRST`` and needs a free half. Half 0 is taken when it is free, otherwise half 1. ``IV_BASE`` is the first vertex of that work unit. A load carries ``IV_CLOSE`` when it ends the turn, ends a ``V_MAX`` cell or fills the interval's combination (see below), and therefore always when it carries ``LAYER_LAST``. An interval's rows lie in one cell and start at or after ``IV_BASE``, so every row offset is below ``V_MAX``.

The scheduler records the context that opened each half and whether that half's interval has rows, from the ``END_VERTEX`` of its latest load. A context with a write rate or a read rate (``cfg_wr_rate`` or ``cfg_rd_rate`` not zero) waits for a half of its own while a half it opened has rows and is not free, is claimed by the dispatch register or is in the three-cycle hold below. Such a context is not eligible and cannot open an interval, so it never holds both halves with rows while its output writes drain at its write rate or its weights arrive at its read rate. It is not backlogged while it waits, as for the read bucket. An interval of hub pieces before the last has no rows and is released without combination, so it does not hold the context back.

The scheduler sums, per half, the charges of the interval's work units whose combination estimate set their charge (``AGG_BOUND`` clear), and while no other context is open a load closes the interval when that sum with the load's charge counted once more is above 4,096 cycles (``LOOKAHEAD``). An interval of alike units of combination of a context alone therefore holds at most 4,096 cycles of it, and the sum and compare take registered operands only. The planner keeps the aggregation estimate of a work unit within 4,096 cycles, or 2,048 for rows over 256 bytes, by its cap (see `Layer start`_), so a unit whose combination estimate set a charge of 4,096 cycles or more belongs to a layer whose single group of 32 vertices combines for that long. The scheduler marks a half long while its interval holds such a unit, which only a layer whose single group combines for longer has. Any context waits for a half of its own with rows that is marked long, whether or not another context is open, so the other half stays free for a context that is posted, opened or reopened later, however long that combination runs. While another context is open, a context also waits for a half of its own whose sum is above 4,096 cycles, so a context posted into its layer finds the other half free. A context alone on any other layer may hold both halves, so it overlaps the reads and aggregation of one interval with the combination of the previous one. A turn that continues after its interval closed opens the next one in the other half.

The sizes involved are those of a wide layer. On INT8 1,024 to 1,024 with two in-edges per vertex, each work unit is one group of 32 vertices, 16 tiles of 1,024 cycles (16,384 cycles of combination, also its charge). An interval holds one such unit, and a layer of 256 vertices eight intervals, each of which marks its half long. The victim below is a layer of 512 vertices of 8 in-edges, INT8 ``SUM_COEF`` with self loops, 64 to 64, on a fixed 170-cycle memory, and must finish within 2.2 times its solo time (``make bench-top_shares_c`` to ``make bench-top_shares_f``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
   * - victim alone (measured)
     - 5,371 to 5,396
   * - victim's limit (2.2 times alone)
     - 11,816 to 11,871
   * - longest wait for a half that the victim can afford
     - about 6,200
   * - combination estimate of one interval of the wide layer
     - 16,384
   * - combination estimate of an interval of any layer whose groups fit 4,096 cycles
     - at most 4,096

The victim can therefore wait for one interval of 4,096 cycles of combination, but not for one group of the wide layer, so a context of such groups must never hold both halves, alone or not, because a context can be opened at any time and cannot take a half back. Charging the combination time does not help, because the charge already is the combination estimate and only orders dispatches.

A context alone on a layer of smaller groups keeps both halves. On 2,048 vertices of 8 in-edges, INT8 500 to 128, the combination factor is 1,000 cycles a group and the cap 1,024 terms of two cycles, so every work unit holds two groups (2,000 cycles of combination against about 1,150 of aggregation), and an interval closes after two units, at 128 vertices and 4,000 cycles, instead of the 256 vertices of a ``V_MAX`` cell. Its feature reads take about half the 6,100 cycles that an interval of 256 vertices needs at both ports, so they hide behind the combination of the previous interval. A layer whose work units the aggregation estimate sets, such as INT8 128 to 128 with 8 in-edges, keeps intervals of whole cells (1,024 vertices, 8,192 cycles of combination), because its reads are the longer part and it would otherwise wait for its own combination. A context opened beside such a layer alone can wait that long for a half. The one-half rule costs a context alone only on layers of groups of 4,096 cycles or more, where combination dominates. On two INT8 1,024 to 256 layers (4,096 cycles a group) and on INT8 1,024 to 1,024 the combination engine takes the intervals of one context one after the other, so an interval aggregated early waits for its turn anyway.

A work unit of rows over 256 bytes holds at most ``floor(2048 / ceil(L / 256))`` terms, 2,048 cycles of aggregation estimate. A context is held once it owes its limit of 4,096 cycles with two units in flight, and a held turn loads one more unit to close its interval once another context waits, so a context that arrives later finds at most three such units, 6,144 cycles, committed ahead of it, within the victim's margin above. Units of 4,095 terms of 512-byte rows, 8,190 cycles each, let two of them stand ahead of the victim before, about 16,000 cycles. Rows of up to 256 bytes keep the cap of ``WU_CAP``, because their units run at up to four terms per cycle on resident rows and the edge and row fetch of a shorter unit would cost the read ports.

``m_ivopen_*`` is driven in the cycle the ``IV_FIRST`` work unit is taken. The half is then not used for three cycles, so ``half_free`` may take up to three cycles to fall, and a half held by the dispatch register is never given to a second interval.

Dispatch register
~~~~~~~~~~~~~~~~~

``m_wu_*`` comes from a one-entry register. The descriptor, ring index and layer sequence are copied into it at the load, so the current descriptor may be replaced while a work unit waits. A waiting work unit of a context that is killed or closed is withdrawn without a handshake, so a killed context never waits for a free edge slot.

Barrier
~~~~~~~

A context's layer is outstanding from the dispatch of its ``LAYER_LAST`` work unit until ``done_valid`` for the context. While it is outstanding, the first work unit of the next layer is not eligible.

Wait bound and share error
--------------------------

Let ``w_c`` be the weights, ``W`` their sum over the backlogged contexts, ``Q`` the quantum, ``C`` the largest charge and ``D`` = 8 the edge slots. A context ends each dispatch with a deficit above ``-C``, so it needs ``R_c = ceil(C / (w_c * Q))`` turns of credit before it can dispatch again, and ``R_c`` is 1 when ``w_c * Q >= C``. No turn starts with more than ``w_j * Q`` of credit, so in each round every other context ``j`` dispatches at most ``w_j * Q + C`` of charge. Between two dispatches of a backlogged context ``c``, with no retire corrections, the other contexts therefore dispatch at most ``R_c`` times the sum over ``j != c`` of ``(w_j * Q + C)`` of charge. A context held by its in-flight limit, at its layer barrier, in write debt or waiting for its read bucket waits for its own work and is not backlogged for this bound. The wait in cycles adds ``D * C`` for the work units already in flight, the three-cycle start of each turn, one cycle after each load within a turn, and any time a turn waits for the planner.

Over ``T`` cycles the charge a backlogged context dispatches differs from its share ``w_c / W`` by at most one turn (``w_c * Q + C``), so its relative share error is at most ``W * Q / T + W * C / (w_c * T)``. The unit fairness test uses weights 1,1,1,1,2,2,4,4 (``W`` = 16), ``Q`` = 64, ``T`` = 40,000 and ``WU_CAP`` = 64 with 16-element INT8 rows. At one cycle per term its largest charge is ``C`` = 64. Its bounds are:

.. list-table::
   :header-rows: 1

   * - Figure
     - Weight 1
     - Weight 2
     - Weight 4
   * - wait bound, cycles
     - 1,920
     - 1,856
     - 1,728
   * - longest wait measured, cycles
     - 1,329
     - 1,323
     - 1,253
   * - share error bound
     - 5.1%
     - 3.8%
     - 3.2%
   * - worst share error measured
     - 2.1%
     - 0.2%
     - 0.3%

The measured rows come from ``make bench-unit_cmd`` (test ``test_fairness``), whose engine model runs each work unit for its aggregation estimate with eight slots. The in-flight limit does not bind in this test, because eight slots of 16-cycle work units stay far below 4,096 cycles.

At the top level, ``make bench-top_targets`` (test ``test_fairness_share``, same weights, ``QUANTUM`` 64, ``WU_CAP`` 64, units of about 56 edges and 63 cycles of estimate) measures the share of each context in dispatched edges. The rows below differ in which retire reports the scheduler charges, and the first row was also run before the deficit moved into a working register.

.. list-table::
   :header-rows: 1

   * - Retire reports charged
     - Work units per context (weights 1,1,1,1,2,2,4,4)
     - Worst share error (target 5%)
   * - every report, ``est - cycles`` either way
     - 32, 30, 30, 29, 63, 60, 131, 134
     - 8.8%
   * - only reports over the estimate
     - 31, 29, 30, 29, 60, 59, 130, 134
     - 7.6%
   * - whole measured time of reports of at least twice the estimate
     - 32, 32, 32, 32, 65, 65, 126, 126
     - 2.0%
   * - the same, with the gather path of the merged design
     - (context 5: 0.1156 of the edges)
     - 7.5%
   * - only the cycles beyond twice the estimate (this design)
     - 28, 27, 27, 27, 54, 54, 113, 113
     - 2.5%

The first three rows were measured before the gather path of the merged design, and no unit of the third took twice its estimate. On the merged design some units of contexts 4 and 5 took just over twice their estimate while ``bw_gather`` had no row ready, which the old rule charged in full (fourth row, from the known issues). The last row is the merged design with this rule. Its longest waits were 1,507 to 1,605 cycles against bounds of 4,608 to 13,056 with ``C`` at ``WU_CAP`` times four cycles.

Shares of read-limited contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take eight contexts of weights 1,1,1,1,2,2,4,4 with the requirements' read bucket (rate 8, depth 512), ``QUANTUM`` 64 and ``WU_CAP`` 64, each on an INT8 ``SUM_COEF`` layer of 16 to 16 with eight in-edges and a self loop per vertex. A row is 16 bytes and starts at a multiple of 16 within its beat, so it touches one beat and ``P`` is 1, although its slot in the input buffer is two beats. ``F = floor((64 * 512 - 1,349) / 70)`` is 448 terms, so the cap stays at 64 terms. The figures of one work unit and one turn are:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - work unit
     - 7 vertices, 56 edges, 63 terms, charge 63 (combination estimate 16)
   * - bound ``B``
     - 63 beats of rows and 8 to 11 of colptr, rowidx, coef and selfcoef, 71 to 74 in all
   * - need ``min(B + 8, depth)``
     - 79 to 82
   * - keep threshold ``K``
     - ``floor((388 + 70 * 64) / 64) + 16`` = 92
   * - first load from a full bucket
     - reserves ``B + K``, about 164, and leaves about 440 beats free and held
   * - second to fifth load, from the held beats
     - leave about 368, 296, 224 and 152, at least ``K``, so the interval stays open
   * - sixth load
     - leaves about 80, fewer than ``K``, and closes the interval
   * - weight-4 credit
     - 256 cycles, 4.06 units, taken as turns of four or five units
   * - refill at rate 8
     - 0.5 beats per cycle, about 1,500 beats in a top-level round of about 3,000 cycles and about 500 in a unit-bench round of about 1,000
   * - beats read by a weight-4 turn
     - at most 5 x 74 = 370

A turn can therefore take six work units from a full bucket, and the longest turn of this shape needs five. The refill of one round covers what a turn reads, and a turn's units retire long before the context's next turn, so every turn starts with the level at the depth and nothing of its own reserved. The read-limited contexts then follow their weights as unlimited ones do. Counted at the slot stride of two beats per row, ``B`` would be 134 to 137 and ``K`` 156, and a turn could take only three units against the 4.06 of a weight-4 credit.

.. list-table::
   :header-rows: 1

   * - Beats per row in ``B``
     - Measured by
     - Units per weight-4 turn
     - Weight-4 share (target 25%)
     - Weight-1 share (target 6.25%)
     - Worst share error (target 5%)
   * - slot stride, 2
     - ``make bench-unit_cmd`` (``test_read_limited_shares``)
     - 3.00
     - 21.6%
     - 7.05%
     - 14.1%
   * - ``P``, 1 (this design)
     - ``make bench-unit_cmd`` (``test_read_limited_shares``)
     - 4.08
     - 25.1%
     - 6.18% to 6.33%
     - 1.3%
   * - slot stride, 2
     - ``make bench-top_shares`` (``test_shares_read_limited``)
     - not counted
     - 21.5%
     - 6.7% to 7.2%
     - 14.8%
   * - ``P``, 1, weights loaded after hand-off
     - ``make bench-top_shares`` (``test_shares_read_limited``), worst of 33 windows
     - not counted
     - 25.71%
     - 5.81%
     - 7.0%
   * - ``P``, 1, weights loaded at the interval open (this design)
     - ``make bench-top_shares`` (``test_shares_read_limited``), worst of 33 windows
     - not counted
     - 24.95%
     - 6.16% to 6.56%
     - 4.9%

The unit bench counts dispatched edges over 40,000 cycles with its own engine and bucket models, and its rounds take about 1,000 cycles. The top-level test counts edges at the ports, as rowidx entries first read in every 40,000-cycle window that starts 4,000 to 12,000 cycles after the doorbells, in steps of 250, and its rounds take about 2,200 cycles, as for unlimited contexts (see `Shares over a short window`_).

A context whose credit needs more than six units of this shape (weight 6 or more at ``QUANTUM`` 64) still falls short of its share, because its turn ends by the keep rule. Waiting in the turn for a retire would stop every other context for as long as the engine work ahead of that retire, which no rate bounds. A second turn in the same round would let the others dispatch up to ``w_j * Q`` more between two dispatches of a waiting context than the wait bound allows. Neither is built.

Shares over a short window
~~~~~~~~~~~~~~~~~~~~~~~~~~

The share error bound above counts ``T`` in cycles of charge. At the top level each turn of the fairness shape opens an interval of its own, which needs a free aggregation-buffer half, so the block dispatches much less charge than it runs cycles. The arithmetic of ``make bench-top_shares_b`` (``test_shares_unlimited``, two layers of 1,500 vertices per context on a fixed 170-cycle memory) is as follows.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - credit of one round
     - ``W * Q`` = 16 x 64 = 1,024 cycles, about 16.25 work units of 63 or 910 edges
   * - work units of a weight-1 turn
     - one (two in every 63rd turn), 56 edges
   * - intervals opened per round
     - eight, on two halves
   * - shortest round
     - four times the hold ``H`` of a half
   * - rounds needed in 40,000 cycles for 5%
     - about 20, so a round of at most 2,000 cycles and ``H`` of at most about 500
   * - ``H`` with the weights loaded after hand-off
     - about 745 cycles: about 535 from the open to the hand-off (graph read, row reads, aggregation) and about 205 of weight and bias load
   * - ``H`` with the weights loaded at the open
     - about 475 cycles

A weight-1 context dispatches 56 edges for each of its turns that falls in the window, so one turn more or less moves its share by one part in the number of rounds in the window. With the load after hand-off a round took about 3,000 cycles, about 13 rounds or 12,000 to 12,400 edges per window, and one turn was about 7% of a weight-1 share. ``bw_comb`` now loads the matrix of an interval when the interval opens, while the other half holds an interval of another context (bw_comb page, Weight loading), so the load overlaps the interval's graph and row reads. A round then takes about 2,200 cycles, with 16,320 to 16,784 edges per window. ``make bench-top_shares_b`` meets 5% in all 33 windows (worst 4.9%, a weight-1 context at 1,072 edges against 1,022), and so does ``make bench-top_shares`` (``test_shares_read_limited``, worst 4.9%). The margin is thin because the round is still above 2,000 cycles. Most of the rest of the hold is the graph read and the row reads of the interval's first unit, one memory round trip each, which the scheduler cannot start before the half is free without making every later interval wait behind that half. ``test_fairness_share`` of ``make bench-top_targets`` runs about 27 rounds on the bench's default 20-cycle memory.

Faults, kill and idle
---------------------

The unit reports ``DESC_RSV``, ``DESC_CODE``, ``DESC_ALIGN``, ``DESC_RANGE``, ``DESC_CHAIN`` and ``COLPTR``. The first fault of a context is kept until it is reported and then the context stops. Faults of several contexts are reported one per cycle, lowest context first: the pending fault is selected into a register, and its bus address is formed from that register in the next cycle, so ``fault_valid`` rises two cycles after a fault enters its pending register. A read response with an error is dropped, and ``bw_rob`` reports it.

Every fault carries ``fault_layer``, the layer sequence of the interface specification modulo 8. A descriptor fault carries the sequence the descriptor would take (``fetch_seq`` of the ring, which moves only when a descriptor passes its checks), and ``COLPTR`` the sequence of the layer being planned. ``ring_layer`` and ``plan_layer`` show the same two values per context, for the faults that ``bw_mpu`` and ``bw_rob`` report on the ring and plan lanes. Neither changes while such a read is outstanding: a context has at most one descriptor read in flight and its sequence moves only when that read passes, and every colptr read of a layer has returned before its last work unit is dispatched, which is when the next descriptor can be fetched. ``bw_host`` holds a fault of a later layer, and keeps ``cq_room`` of the context low meanwhile, so the scheduler starts no further layer of it.

A context is cleared while ``ctx_kill`` is high or ``cfg_open`` is low. Clearing resets its head, tail, layer sequence, current descriptor, planner state, colptr slots, queue, deficit, corrections, charge and bound in flight, and barrier flag, and withdraws its work unit from the dispatch register. ``bw_marb`` clears the context's reserved beats on the same kill. Responses that still arrive for it are ignored. ``idle[c]`` is registered and is high when the context has no fetch, no current descriptor, no planner state, no queued or waiting work unit, no turn, no outstanding layer and no unreported fault. ``ctx_busy[c]`` is high from the descriptor fetch until the layer's completion.

Verification
------------

The unit bench is ``dv/units/cmd`` (bench ``unit_cmd``). It drives descriptors and colptr through fake read responses with random latency on both ports, models the edge slots, the halves, retire reports and completions, and compares against a model written from the interface specification (``cmd_model.py``). The bound checker ``dv/checkers/bw_cmd_checker.sv`` is compiled in.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_reset_state``
     - idle after reset, a doorbell in the first cycle after reset
   * - ``test_validation``
     - 18 illegal descriptors, each code and fault address, no dispatch, idle after the kill
   * - ``test_validation_word2``
     - reserved word 2 bits and the ``out_shift`` position
   * - ``test_chain``
     - a good pair as one layer with the second in ``DESC2`` and zero there for the next layer, a missing second, four inconsistent pairs, an illegal second
   * - ``test_work_units``
     - twelve random layers on three contexts (hubs, empty vertices, sampled, BF16, ``SUM_COEF``, unaligned graph arrays, ``flen_in`` 16 to 1,024) against the model, including charge and read bound, intervals, barrier
   * - ``test_colptr_fault``
     - ``COLPTR`` code and entry address, nothing dispatched past the entry
   * - ``test_offsets_past_4g``, ``test_colptr_fault_past_4g``
     - a ring at ``RING_BASE`` 0xFFFFFFC0 whose second entry lies at 4 GB, colptr arrays from 0xFFFFFF80 and 0xFFFFFFC0 across 4 GB against the model, and a ``COLPTR`` fault of an entry past 4 GB with its bus address
   * - ``test_fault_layer``
     - a ``COLPTR`` fault of a context's second layer carries layer 1, and ``plan_layer`` shows layer 1 for its colptr reads
   * - ``test_kill``
     - kill in mid-layer, idle within 50 cycles, the other context exact, reopen
   * - ``test_fairness``
     - shares and longest waits with eight backlogged contexts
   * - ``test_retire_correction``
     - a context whose work units take twice their estimate gets about half the edges
   * - ``test_retire_stretch``
     - a context whose work units take one and a half times their estimate is charged the estimate and gets as many edges as its neighbour
   * - ``test_write_debt_skip``
     - no turn while in write debt, resume after
   * - ``test_reset_mid_traffic``
     - reset with two contexts running, outputs low in reset, a doorbell in the first cycle after it
   * - ``test_ring_wrap``
     - a ring of three entries wraps, ring indices of the layers
   * - ``test_kill_random``
     - 40 kills at random points of fetch, planning and dispatch, idle within 50 cycles, reopen
   * - ``test_solo_intervals``
     - a context alone closes intervals only at ``V_MAX`` cells and at the layer end
   * - ``test_flight_limit``
     - a context alone with 1,024-element rows keeps at most its limit plus two work units of charge in flight, also ahead of a context posted later (the bench's engine reports its progress, so the owed time is checked by the checker)
   * - ``test_comb_limit``
     - INT8 1,024 to 1,024 with one in-edge per vertex: every unit is one group of 32 vertices charged its combination estimate
   * - ``test_sampled_cap``
     - sampled layers of 40 and 64 samples under ``WU_CAP`` 16 hold whole vertices, no hub pieces
   * - ``test_read_reservation``
     - a read-limited context (rate 8, depth 512) beside an unlimited one: units against the model, read beats of the bucket model within ``depth + rate * T / 16``, every refund against the bench's own count, the unlimited context not held
   * - ``test_reservation_random``
     - three read-limited contexts with random formats, lengths, hubs, ``SUM_COEF`` and sampled layers, some sampled units over the depth
   * - ``test_kill_in_reservation``
     - a read-limited context killed with reservations in flight sends nothing more, and after reopening its refunds count only the new units
   * - ``test_write_limited_one_half``
     - with halves held 600 cycles past their last retire, an unlimited context alone opens intervals while it holds the other half, and a write-limited one never does. Each interval is one work unit of 128 rows whose aggregation estimate sets its charge, so the rule for long combination does not apply
   * - ``test_read_limited_turn_yields``
     - a read-limited context with a deep bucket (rate 1, depth 4,096, ``WU_CAP`` 256) whose descriptor and colptr reads are charged to its bucket, beside an unlimited one: units against the model, intervals that hold beats and their cuts, refunds, the read-rate bound, and no gap of the other context as long as a refill
   * - ``test_read_limited_shares``
     - eight read-limited contexts (rate 8, depth 512) weighted 1,1,1,1,2,2,4,4 on INT8 16 to 16: every share of the edges dispatched over 40,000 cycles within 5% of its weight share, and the read rate of a weight-1 and a weight-4 context within the bucket (see `Shares of read-limited contexts`_)
   * - ``test_long_combination_one_half``
     - an INT8 1,024 to 1,024 layer whose halves stay busy 30,000 cycles after their intervals retire never takes the second half, and a victim that is open from the start and posted 3,000 cycles later gets its first work unit within 3,000 cycles
   * - ``test_long_combination_late_victim``
     - the same with the victim opened only at its doorbell, so the wide context is alone until then
   * - ``test_long_combination_reopened_victim``
     - the same with a first layer of the victim posted 500 cycles and aborted 1,500 cycles after the wide layer's doorbell, and the victim closed, then opened again at its second doorbell
   * - ``test_capped_intervals_both_halves``
     - a context alone on INT8 500 to 128 (512 vertices of 8 in-edges): every interval closes within 4,096 cycles of combination and above half of it, every cell end closes one, and every interval but the first opens while the other half is held
   * - ``test_wide_row_units_victim``
     - two layers of INT8 512 to 512 (128 vertices of 64 in-edges) and a victim posted 3,000 cycles later: every aggressor unit's aggregation estimate is within 4,096 cycles, the first layer's units match the model, and the victim's first unit starts in the engine within three times 4,096 cycles of its dispatch
   * - ``test_wide_row_units_exact_degree``
     - the same with INT8 1,024 to 1,024 layers of exactly 128 in-edges without self loops
   * - ``test_charge_new_head``
     - a context alone with fast retires and 37 different charges: after every load the deficit equals the one before less the model's charge of that unit (with the refill and layer-end rules), including loads two cycles after a pop and in the first cycle after an empty queue

The checker asserts handshake stability, read alignment, interval opening with the first work unit on a free half, that a write-limited context never opens a half while an interval of its own holds the other, that no context opens a half while an interval of its own with more than 4,096 cycles of combination holds the other, work-unit shape, that intervals of two contexts never interleave, the layer barrier, that a hub's pieces follow each other, and the wait bound in charge (checked while every ``w_c * Q`` is at least the largest charge, no correction has occurred and no context is read-limited or in write debt). It also keeps its own count of the charge in flight and of the halves of the row-pass reports per context, flags a retire report for a context with nothing in flight and progress beyond what a context has in flight, and asserts that no context owes more than its limit plus two of the largest charges, or three if that is more. For reservation it keeps its own model of the held beats and asserts that every load of a read-limited context without held beats sees ``rd_avail``, less the previous load's reservation, at or above the need, that a load from held beats has a bound within them, that a load leaving the interval open leaves the keep threshold free and held, that the need is ``min(RD_BEATS + 8, depth)``, and that every load is reported on ``m_resv_*`` with its bound, plus the keep threshold when it starts to hold beats.

``formal/bw_cmd_sched.sby`` checks the wait bound in charge on ``bw_cmd_sched`` with four contexts, weights 1, 2, 1, 1, ``Q`` = 2, charges of 1 or 2 and an in-flight floor (``LOOKAHEAD``) of 3, so the in-flight limit binds. Queue heads are free inputs that hold until popped, with free ``LAYER_FIRST``, ``LAYER_LAST`` and ``GRID_END`` bits and free read bound, need and keep values of 0 to 3. ``half_free``, the dispatch ready, the layer completions, the kills (``ctx_clear``), the read-limited and write-limited flags (held while a context is open) and the free beats of every context (-4 to 3) are free as well. Every queue head of the harness has ``AGG_BOUND`` clear, so a half whose interval sums more than ``LOOKAHEAD`` of charge holds its context back, whether or not another context is open, as in the design. Retire reports are free: each one takes 1 or 2 cycles of charge from a context with work in flight and leaves 1 or 2 for every work unit still in flight, and has a free ``AGG_BOUND`` bit and free measured cycles from 0 to twice its estimate plus three, so some reports are charged as corrections of up to three cycles. Row-pass reports are free as well: each adds a half of 0 or 1 to a context with work in flight, while the halves stay within half its charge in flight. The engine's progress is free within what a real engine can report: at most the charge of the context's oldest work unit in flight, never falling while its unit runs, back to zero in the cycle of that unit's retire report or a kill, and moving to another context only from zero. A context that is not eligible (held by its in-flight limit, at its barrier, waiting for its read bucket or for a half of its own, or cleared) is not counted as waiting. The harness also asserts that no context owes more than its limit plus two work units, that the owed time never exceeds the charge in flight of the cycle before, that the two in-flight counts agree, that beats are held only for the open interval of the context in its turn, that no deficit exceeds one turn's credit, that a collected correction is never positive, and that a deficit stays above ``-CMAX`` while no correction of its context is pending. With corrections the wait bound is asserted per round: while a context waits, the others dispatch at most one round's charge for each of its turn starts that ended without a dispatch, plus one round, and at most one round while none of its corrections is pending. The ``bmc`` task checks all of this to depth 10 (``make proof-bw_cmd_sched.bmc``). The ``prove`` task (PDR, ``make proof-bw_cmd_sched.prove``) proves the same properties unbounded with the kills, layer ends, reservation inputs, the engine's progress and the row-pass reports tied off (``BW_FORMAL_EXTRAS`` undefined), because with them free it had not finished after 27 minutes, and with only the progress free it had not finished in the 30 minutes of ``make formal``. The run times are given in the verification document. Retire corrections are free only in the ``bmc`` task (``BW_FORMAL_CORRECTIONS``). With them free, the ``prove`` task had not finished after 30 minutes, so it ties them off as well. How many rounds a context needs after a correction follows from its deficit, as given in `Wait bound and share error`_, and the harness does not assert that number.

Not done
--------

* A unit is charged its estimate up to twice its estimate and the cycles beyond that on top, so a context whose units run slow can take up to twice its weight share of aggregation time. Its share of dispatched terms is still its weight share.
* A context with a write rate still holds one half for as long as combination of its interval waits for its output writes. In ``top_split.test_victim_two_aggressors`` that half and the other one, held by a context whose interval takes about 49,000 cycles of combination, kept the victim out of both halves for the whole of its limit (see the known issues).
* The reservation can be starved by the same context's own weight and colptr reads, which take every beat as it refills while the work unit waits for its whole need. Only that context is slowed. While beats are held for an open interval, the same reads wait instead, for at most the rest of that interval.
* Because the keep threshold is the need of the layer's largest work unit, a read-limited context whose units are cut by the bucket closes its interval with nearly every work unit, so its intervals hold one work unit each.
* The in-flight floor of 4,096 cycles is a constant of the RTL, not a register.
* A read-limited context that shares the block gets a turn once per round, and a turn ends by the keep rule once the bucket holds no further work unit, while the other contexts' turns run their whole credit. Each turn starts with a whole credit, but where the credit needs more beats of bound than the depth holds, as for a context of weight 6 or more on the fairness shape, the context still falls below its weight share (see `Shares of read-limited contexts`_). The wait bound, which counts such a context as waiting for its bucket, does not cover it. A turn that resumes ahead of the rotation once the bucket refills was considered and not built, because it changes the wait bound of the other contexts.
* A read-limited context is kept to one half with rows, so its intervals are no longer overlapped with each other's combination. Its layers take longer where combination or weights, rather than its bucket, set the pace.
* Counting a unit at half after its row pass moves the loads of the next interval by a few hundred cycles on the target layer, and the port-utilization target stays out of reach, because ``bw_edge`` makes one row pass after another and the passes of units whose rows hit leave the ports idle (see `Target layer`_). A row pass of units not yet dispatched, or ahead of the scan, is not built.
* The half rests on the resident rate of gather beats, which is not a worst case. Rows that share one bank pair of the input buffer, and a run of one term ahead of a longer run, give one term per beat, so such a unit takes up to twice what it counts. Layers whose sources span several windows or whose rows cannot pair (for example ``flen_in`` 100, where every run can be one term) do not count half.
* ``test_retire_correction`` of the unit bench still expects the rule before this design (units of twice their estimate charged their whole measured time), which now charges them their estimate, so it fails until its expectations follow the revised rule and is listed as a known failure of ``unit_cmd``.
* A context whose pieces both report can load a third piece of ``WU_CAP`` terms as soon as the engine starts the first, about one piece earlier than with whole charges (see `Target layer`_). No test places a newcomer behind such a context after its row passes, so the effect on the victim limit is not measured.
* The refund of a retire is now formed from a register of the retire's context, two cycles after the report, to take the report port off the path into ``refund_left_reg`` that missed the clock in the unit synthesis. The unit was not synthesized again after this change, so the figure of that path is not measured.
* The in-flight limit and the reservation were checked by the unit bench, the checker and the proof with retire reports of free timing. No top-level test of the project runs a read-limited context. One probe run outside the project (rate 8, depth 512, a 300-vertex INT8 layer beside an unlimited context) matched the model's outputs and stayed within the reservations and the read-rate bound, which is the only check of ``RD_BEATS`` against ``bw_edge`` and ``bw_gather`` (see the known issues).
* After each large aggressor work unit the engine sat idle for up to about 3,000 cycles in the victim run, while the next work unit's edges and features were fetched, although that work unit had been dispatched long before. This lies after ``bw_cmd`` and was not investigated here.
* Under the aggressor's memory traffic the victim's first work unit reached its queue 663 cycles after the victim was posted in the probe with the limit and 2,196 cycles in the probe without it, against 542 alone. The planner keeps four 128-byte colptr blocks per context, so a layer's planning waits for memory round trips when the ports are busy.
* The unit was synthesized alone with the unit synthesis script of ``make pnr`` at the slow corner, with the port delays of the unit constraints (see the known issues for the figures). In four such runs, one before and three after the last changes to the reservation sums, the worst path from a register of the unit to a register of the unit lay between -51 ps and +32 ps. It started at ``u_ring.req_idx_reg`` or ``fault_pend_reg`` and ended at ``u_ring.req_off_reg`` or ``fault_addr_reg``, and it moved between runs of nearly the same logic. The path from ``fault_pend_reg`` to ``fault_addr_reg`` (-199 ps in the last full-size synthesis) now has a register between the pick and the address add. The unit was not synthesized again after that change. Paths that start at an input port fail in that run, because the constraints give every port 40% of the period; at the top level those inputs come from registers of other units, and the full-size synthesis has not been repeated. The read bound's last stage adds five terms and compares with the depth in one cycle.
* Line coverage was measured once by hand under Verilator before the reservation was added: 643 of 652 annotated lines (98%) of ``bw_cmd`` and its leaf modules. It was not measured again.
* The bench starts from a random two-state initial state of ``bw_cmd`` only. Reset is tested with the memory and engine models reset at the same time, as the interface specification requires.
* The planner takes at most one colptr entry per cycle, with two idle cycles per 64-byte beat and four 128-byte blocks of prefetch per context. Layers with very small rows and low degree can outrun it.
