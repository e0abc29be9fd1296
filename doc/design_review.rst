Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan, and a second set of cases was later worked through the plan in the same way. Each row gives the failing case, its severity, the fix now in the specification or the reason for none, and the test or run that covers it. A row whose covering test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Two contexts with rows of 1 and 1,024 INT8 elements share the input buffer with per-context slot geometry, so one context's fill overwrites the other's pinned rows and a later hit returns the other context's data.
     - high
     - Slot geometry is buffer-wide; a work unit with another geometry waits until every window in flight retires.
     - ``top.test_flen_1_and_1024`` (two contexts, rows of 1 and 1,024 elements), ``top.test_gcn_int8`` (flen_in 128 then 500 on one context), ``unit_gather.test_geometry_and_isolation``, with the bw_gather isolation checker bound.
   * - DR-02
     - Row tags in RAM survive reset and epoch counters restart or wrap, so a context hits on a previous tenant's row.
     - high
     - Per-slot valid bit and in-flight interval id in flops, cleared in one cycle on interval retire, kill, geometry change and reset.
     - ``top_random.test_gcn_int8_random_start``, ``top_stress.test_reopen_new_rows``, ``unit_gather.test_interval_retire`` and ``unit_gather.test_kill``.
   * - DR-03
     - A throttled context holds the in-order aggregation path or the single output buffer for thousands of cycles and slows every other context.
     - high
     - Read beats are reserved per work unit at dispatch and edge and gather reads are never held; writes are never held and write debt is enforced at dispatch; the output buffer has two regions. The debt floor is removed (second review, case 4).
     - ``unit_cmd.test_read_reservation``, ``unit_cmd.test_write_debt_skip``, ``unit_marb.test_read_reservation``, ``unit_marb.test_read_hold`` and ``unit_marb.test_write_debt``. ``post_unit.test_throttled_region`` and ``post_unit.test_kill_features`` for the output regions, and ``top_isolation.test_victim_read_throttled`` and ``top_isolation.test_victim_write_throttled`` at the top level.
   * - DR-04
     - A reset with bursts and reads outstanding leaves the interconnect completing them against later transactions.
     - high
     - The interface specification requires the memory ports to be reset with their interconnect, and provides ``QUIESCE`` for software.
     - ``top.test_reset_mid_traffic`` (block and memory model reset together), ``top_stress.test_quiesce_then_reset``, ``top.test_registers`` and ``unit_host.test_first_cycle_after_reset``.
   * - DR-05
     - A window check on whole ranges faults a legal row that ends mid-beat at the window end, and a byte-exact check lets the rest of the beat reach the port.
     - medium
     - Windows in 64-byte granules, checked on whole beats.
     - ``formal/bw_mpu.sby`` (bounded), ``unit_mpu.test_window_faults``, and ``top.test_flen_1_and_1024``, whose feat_in windows end mid-beat after the last row.
   * - DR-06
     - A layer whose input is the previous layer's output is dispatched while that output is still being written.
     - high
     - Per-context layer barrier on completion of every write.
     - ``top.test_dependent_layers``.
   * - DR-07
     - A quantum of 4,096 edges makes one DRR round longer than the 40,000-cycle measurement.
     - high
     - Signed deficit, ``QUANTUM`` register below the unit size, ``WU_CAP`` register, share error stated in the specification.
     - ``unit_cmd.test_fairness`` (worst share error 2.63% at ``QUANTUM`` 64), ``top_targets.test_fairness_share`` and the wait-bound proof ``formal/bw_cmd_sched.sby``.
   * - DR-08
     - Charging edges lets an aggressor's hub pieces, which cost more cycles per edge, take most of the engine.
     - high
     - Work units are charged engine cycles, corrected at retire. A context's aggregation estimate in flight is limited, because aggregation runs in dispatch order.
     - ``top_targets.test_victim_slowdown`` (2.02 times solo after the in-flight limit of the scheduler was added, 4.64 before), ``unit_cmd.test_flight_limit`` and ``unit_cmd.test_retire_correction``.
   * - DR-09
     - GIN with eps = 0.1 needs a self weight above 1.0 and the chain flag on the first descriptor to size the interval.
     - medium
     - Self weight field (Q2.14 or BF16); ``mlp_next`` and ``hidden`` on the first descriptor; the pair is checked together.
     - ``top.test_fault_desc_chain`` and ``unit_cmd.test_chain`` cover the pair check. Chained execution is not built, so ``top_features.test_gin_chain`` fails (known issue).
   * - DR-10
     - Fixed intervals of 256 vertices used a quarter of a half, so aggregation ran only one interval ahead.
     - high
     - An interval fills a half and closes early only at a context switch or layer end; tags are shared across its work units.
     - ``top_targets.test_port_utilization`` and ``unit_cmd.test_solo_intervals``.
   * - DR-11
     - Rows padded to whole RAM words overflow a half at flen 602.
     - medium
     - ``V_MAX`` uses rows padded to 16 elements.
     - ``agg.test_flen_602`` and ``comb_unit.test_sizes`` (flen_in 602). Not yet: a top-level layer of 500 with a hidden width of 128 filling a half, which needs chaining.
   * - DR-12
     - One-beat reads hold a slot for a whole round trip, so 128 slots carry at most 73% of a port.
     - medium
     - Feature, output, weight and bias pointers must be 128-byte aligned; rows of 64 bytes or less are a stated limit.
     - ``top.test_fault_desc_align``. Not yet: utilization measured at flen 16.
   * - DR-13
     - MAX over all-negative terms read a zero from an untouched partial row; a single BF16 destination with a short row cannot keep a three-stage adder busy.
     - medium
     - A destination starts from its first term; BF16 interleaves up to four destinations; the one-destination case is a stated limit.
     - ``top_stress.test_max_all_negative``, ``agg.test_max_negative``, ``agg.test_bf16_max_special`` and ``top_features.test_bf16_max_specials``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A wide layer (1,024 to 1,024, one edge per vertex) costs 128 times more combination than aggregation cycles, so charging aggregation cycles alone lets it hold both halves and slows a victim about 100 times.
     - high
     - A work unit is charged the larger of its aggregation and combination estimates, the planner closes a work unit before a group of 32 vertices that would take its combination estimate past the aggregation estimate of a full work unit, and the in-flight limit counts the charge (interface specification, Work units and scheduling).
     - ``unit_cmd.test_comb_limit`` (1,024 to 1,024, one in-edge per vertex, every unit one group), ``unit_cmd.test_work_units`` and ``unit_cmd.test_flight_limit``. Not yet: a top-level victim test against a wide-layer aggressor.
   * - 2
     - INT8 MEAN with 15 fraction bits saturates after 517 terms of 127, so a hub's mean is wrong and the model agrees because it follows the same rule.
     - high
     - MEAN accumulates integers without fraction bits and the input stage scales by ``recip(n)`` into Q16.15 (interface specification, INT8 aggregation).
     - ``agg.test_mean_counts`` and ``top.test_mean_empty_vertex``. Not yet: MEAN on a hub of 2,048 in-edges of value 100.
   * - 3
     - Window forming that scans every column cursor per window costs about a million visits for a work unit of 4,096 edges on a large sparse graph.
     - high
     - Each column's next row is kept in flops and each window visits only the columns that have a term in it, through a two-level priority encoder, so a window costs about one cycle per term and run (bw_edge unit page).
     - ``unit_edge.test_sparse_wide``: 1,024 columns over a row range of 2^20 take 32,740 cycles, where a scan of every column per window would take about 3.3 million.
   * - 4
     - With the driver's token settings, a debt floor either stalls every tenant behind one unit or lets a context read far above its rate.
     - high
     - A work unit is dispatched only when its context's read bucket holds its worst-case read beats, which are reserved and refunded at retire; the planner cuts units to fit the depth; other reads wait while fewer than eight beats are free; the floor and its register are removed (interface specification, Read reservation).
     - ``unit_cmd.test_read_reservation``, ``unit_cmd.test_reservation_random``, ``unit_cmd.test_kill_in_reservation``, ``unit_marb.test_read_reservation`` and ``unit_marb.test_read_hold`` (read-rate bound over spans of 16 to 4,096 cycles). Not yet: a top-level read-throttled aggressor test, so the bound is checked against the bench models of the edge and gather reads only.
   * - 5
     - A hub's self edge can be inserted by two pieces or by none when a piece boundary falls near row ``v``.
     - medium
     - Hubs are cut every ``WU_CAP - 1`` real edges and a per-context flag decides which piece inserts the self edge (interface specification, Work units and scheduling).
     - ``unit_edge.test_hub_pieces``, ``agg.test_hub_pieces`` and ``top.test_hub_small_wu_cap``.
   * - 6
     - With one INT8 element per lane per cycle, aggregation of the target graph takes at least 9,216 cycles, so the ports can be busy at most about 78% of the time.
     - high
     - None yet. Two INT8 elements per lane per cycle with a matching gather width is the candidate fix.
     - ``top_targets.test_port_utilization``. Listed in the known issues.
