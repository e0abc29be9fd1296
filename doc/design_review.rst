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
     - ``top.test_fault_desc_chain`` and ``unit_cmd.test_chain`` cover the pair check. Chained execution runs in ``top_features.test_gin_chain`` (eps of 0.1 over flen_in 602) and ``top_features.test_gin_chain_bf16``.
   * - DR-10
     - Fixed intervals of 256 vertices used a quarter of a half, so aggregation ran only one interval ahead.
     - high
     - An interval fills a half and closes early only at a context switch or layer end; tags are shared across its work units.
     - ``top_targets.test_port_utilization`` and ``unit_cmd.test_solo_intervals``.
   * - DR-11
     - Rows padded to whole RAM words overflow a half at flen 602.
     - medium
     - ``V_MAX`` uses rows padded to 16 elements.
     - ``agg.test_flen_602`` and ``comb_unit.test_sizes`` (flen_in 602). ``top_corners.test_flen_500_602_int8`` and ``top_corners.test_flen_500_602_bf16`` at the top level. Not yet: a layer of 500 with a hidden width of 128 filling a half.
   * - DR-12
     - One-beat reads hold a slot for a whole round trip, so 128 slots carry at most 73% of a port.
     - medium
     - Feature, output, weight and bias pointers must be 128-byte aligned; rows of 64 bytes or less are a stated limit.
     - ``top.test_fault_desc_align``, and ``top_targets.test_port_utilization_flen_16``, which reports 20.0%.
   * - DR-13
     - MAX over all-negative terms read a zero from an untouched partial row; a single BF16 destination with a short row cannot keep a three-stage adder busy.
     - medium
     - A destination starts from its first term. BF16 runs of rows of up to 256 elements are interleaved, up to three at a time, through a 32-entry reorder window in bw_agg (0.989 chunks per cycle at 128 elements and 0.996 at 256, degree 8). The one-destination case is a stated limit.
     - ``top_stress.test_max_all_negative``, ``agg.test_max_negative``, ``agg.test_bf16_max_special``, ``top_features.test_bf16_max_specials``, ``agg.test_bf16_rate``, ``agg.test_bf16_interleave`` and ``agg.test_bf16_reset_in_window``.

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
     - ``unit_cmd.test_comb_limit`` (1,024 to 1,024, one in-edge per vertex, every unit one group), ``unit_cmd.test_work_units``, ``unit_cmd.test_flight_limit`` and ``top_isolation.test_victim_wide_aggressor``, which still fails (known issue).
   * - 2
     - INT8 MEAN with 15 fraction bits saturates after 517 terms of 127, so a hub's mean is wrong and the model agrees because it follows the same rule.
     - high
     - MEAN accumulates integers without fraction bits and the input stage scales by ``recip(n)`` into Q16.15 (interface specification, INT8 aggregation).
     - ``agg.test_mean_counts``, ``top.test_mean_empty_vertex`` and ``top_corners.test_int8_mean_2048_in_edges``.
   * - 3
     - Window forming that scans every column cursor per window costs about a million visits for a work unit of 4,096 edges on a large sparse graph.
     - high
     - Each column's next row is kept in flops and each window visits only the columns that have a term in it, through a two-level priority encoder, and the next window starts from minima kept during the current one (bw_edge unit page). A window still costs four to five cycles, and the sort by source row that would make the cost follow the edge count is not built.
     - ``unit_edge.test_sparse_wide``: 1,024 columns over a row range of 2^20 take 15,240 cycles, where a scan of every column per window would take about 3.3 million. ``unit_edge.test_sparse_rate`` asks for about one cycle per four terms and fails (known issue).
   * - 4
     - With the driver's token settings, a debt floor either stalls every tenant behind one unit or lets a context read far above its rate.
     - high
     - A work unit is dispatched only when its context's read bucket holds its worst-case read beats, which are reserved and refunded at retire; the planner cuts units to fit the depth; other reads wait while fewer than eight beats are free; the floor and its register are removed (interface specification, Read reservation).
     - ``unit_cmd.test_read_reservation``, ``unit_cmd.test_reservation_random``, ``unit_cmd.test_kill_in_reservation``, ``unit_marb.test_read_reservation`` and ``unit_marb.test_read_hold`` (read-rate bound over spans of 16 to 4,096 cycles). At the top level ``top_isolation.test_victim_read_throttled`` checks the bound on the port trace.
   * - 5
     - A hub's self edge can be inserted by two pieces or by none when a piece boundary falls near row ``v``.
     - medium
     - Hubs are cut every ``WU_CAP - 1`` real edges and a per-context flag decides which piece inserts the self edge (interface specification, Work units and scheduling).
     - ``unit_edge.test_hub_pieces``, ``agg.test_hub_pieces`` and ``top.test_hub_small_wu_cap``.
   * - 6
     - With one INT8 element per lane per cycle, aggregation of the target graph takes at least 9,216 cycles, so the ports can be busy at most about 78% of the time.
     - high
     - Each lane takes two INT8 elements per cycle through a fold of up to four terms, the edge stream carries four edges per transfer and the input buffer has 16 banks (review of the faster aggregation path, below). The target is still missed.
     - ``top_targets.test_port_utilization``, 35.9% against 85%, listed in the known issues.

Review of the faster aggregation path
-------------------------------------

The revision that widened the edge stream to four edges per transfer, doubled the INT8 lanes and changed the input-buffer slot stride was reviewed on the revised specification by a reviewer who had no part in it, while the RTL was being written. The reviewer read the documents and no RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - With one distinct row per row-stream transfer, the target graph sends about 8,700 row transfers for 4,053 misses, so the feature-read span is at least about 7,900 cycles and the ports are busy at most about 60% of it.
     - high
     - Fixed in part. bw_edge sends up to four rows of a window per transfer and bw_gather looks up four rows per cycle on rows that hit, but rows that miss still leave at about one per cycle, one read request each.
     - ``unit_edge.test_window_rate`` (4.00 rows per transfer), ``unit_gather.test_row_rate``, and ``top_targets.test_port_utilization`` (37.3%), a listed known failure.
   * - A2
     - Row ``r`` uses slot ``r mod N`` in every interval, so the next interval's first misses wait on slots pinned by the current interval's windows and the ports idle through most of its aggregation (at most about 79%).
     - high
     - Rows of an interval in half 1 sit ``N / 2`` slots further on, so the next interval's fills do not wait on the current interval's pinned slots when their windows line up (bw_gather unit page).
     - ``unit_gather.test_geometry_and_isolation`` and ``top_targets.test_port_utilization``.
   * - A3
     - The aggregation estimate kept the old rate, so only two work units of the target graph are in flight, and a correction at retire below the combination estimate lets an aggressor take about 3.7 array cycles per victim cycle.
     - high
     - The aggregation estimate follows the new rates and the charge, the in-flight limit and the planner's cut use the larger of the two estimates (interface specification, Work units and scheduling). A retire correction can still take a charge below the unit's combination estimate, which stays open.
     - ``unit_cmd.test_work_units``, ``unit_cmd.test_retire_correction`` and ``top_isolation.test_victim_wide_aggressor``.
   * - A4
     - 128 fill entries of 256 beats over a 175-cycle round trip cap feature reads at 1.46 beats per cycle, so the target can reach at most about 83.5%.
     - high
     - Not fixed. The gather unit keeps 256 outstanding beats, stated on its unit page as a limit below port rate. Its fill entries were raised to 256, 32 for each of its eight slot banks.
     - ``unit_gather.test_throughput`` reports the rate.
   * - A5
     - Four random 128-byte rows from eight single-port banks (bank pair ``s mod 4``) avoid each other in 9.4% of cycles and average 2.2 rows per cycle in order.
     - high
     - Partly fixed. The buffer has 16 banks and a beat takes rows of one transfer up to the first bank conflict, which gave 2.05 terms per cycle on resident 128-byte rows. Beats now take rows across the transfers of one window, and the second run of a pair beat may go on into the next beat: 3.12 terms per cycle with the output ready in 90% of cycles (3.47 always ready).
     - ``unit_gather.test_read_rate`` (checks 3.0).
   * - A6
     - A 512-byte chunk that starts inside a beat spans nine beats, and beats ``b`` and ``b + 8`` share a bank, so INT8 rows of 500 elements take about 1.75 cycles per term.
     - medium
     - Partly fixed by the 16 banks. INT8 rows over 256 elements still run at 256 elements per cycle.
     - ``unit_gather.test_pins_and_lengths`` and ``top_corners.test_flen_500_602_int8`` for correctness only.
   * - A7
     - ``bw_pipe`` takes one row write and one partial read per cycle, so short runs (sparse graphs, ``H`` of 256) limit the rate to about 1.6 terms per cycle or less.
     - medium
     - Partly fixed. A run that starts from a partial row no longer costs an extra cycle, bw_agg keeps eight partial rows in flight, and a beat can hold two short runs whose rows bw_pipe writes and reads in one access (2.3 terms per cycle on the sparse case). The second run of a pair beat may now go on into the next beat, which gives 3.59 terms per cycle on the dense case and 2.41 on the sparse one. Beats of four destinations and an own running destination per half of the lanes are not built.
     - ``agg.test_gcn_rate`` (checks 3.0 on the dense case) and ``agg.test_short_runs_rate``.
   * - A8
     - A geometry change is detected on ``R``, so INT8 rows of 128 then 100 elements (``R`` = 2, strides 2 and 3) share the buffer and the second context's three-beat rows overwrite the first's pinned rows.
     - high
     - A geometry change is detected on the stride ``S``, so rows of 128 and 100 bytes no longer share the buffer geometry.
     - ``unit_gather.test_geometry_and_isolation``.
   * - A9
     - A folded term applied as an add followed by a clamp to arbitrary bounds puts a compare in series with the 32-bit add in the accumulator loop.
     - low
     - The lane compares the accumulator with the folded bounds less the folded sum in parallel with the add.
     - ``agg.test_fold_saturation``; timing of the new lane is not yet measured by ``make synth``.
   * - A10
     - With 64 edge beats outstanding over a 175-cycle round trip, SUM_COEF work units fetch at most about 3.9 terms per cycle.
     - low
     - bw_edge keeps 128 graph beats in flight.
     - ``unit_edge.test_throughput``.

Review of split mode and the scheduler charge
---------------------------------------------

Split mode of the array, the charge rule for retire corrections, full buckets on reopen and the input registers added to bw_rob, bw_mpu, bw_edge and the scheduler for timing were reviewed on the revised documents by a reviewer who had no part in them, after the RTL was written. The reviewer read the documents and no RTL, and did not work through reset in mid-split, BF16 beside INT8 tiles, or the bw_gather, bw_agg and bw_host pages.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A killed interval queued in bw_comb behind another context's interval is freed only when the sequencer reaches it in arrival order, after up to two groups of the other interval: 2,164 cycles for 128 to 512, and up to 32,768 (INT8 1,024 to 1,024 joined), 65,536 (split) or 131,072 (BF16) against the quiesce limit of 1,500.
     - high
     - A killed entry is marked read at once, so its half is released as soon as its outstanding read answers are back, and a killed, released entry leaves the busy report of its side and the ordering check against the other side (bw_comb page, Kill). The entry itself stays in the table until the sequencer passes it.
     - ``comb_unit.test_kill_behind`` (idle 5 cycles after the kill, 1,558 before the fix) and ``top_split.test_split_abort_waiting_interval``.
   * - S2
     - A write-throttled context is checked for write debt only at dispatch, so it can open a second interval in the other half while the first still has thousands of rows to write. At 1 beat per 16 cycles an interval of 1,024 rows of 512 bytes holds the victim out of both halves for about 112,000 cycles, about 17 times the victim's solo time.
     - high
     - A context with a write rate opens an interval only while neither half holds an earlier interval of its own, so it holds at most one half (interface specification, Read reservation). It still holds that half until combination has taken every row, which waits for its writes.
     - ``unit_cmd.test_write_limited_one_half``, and ``top_aggpath.test_write_throttled_interval`` (two intervals of 1,024 output beats at 2 beats per 16 cycles, depth 64), which failed at 3.61 times the victim's solo time before the fix and passes after it. ``top_isolation.test_victim_write_throttled`` uses a layer whose rows fit the bucket and passes. ``top_split.test_victim_two_aggressors`` still fails, for a cause traced in the known issues.
   * - S3
     - The held weight reads of a read-limited context fill the four entries of the weight lane on both ports, so the other side's weight loader gets one request in per read the held context issues (about 16,100 cycles for a 500 to 128 load that takes about 2,700 alone). Ring reads of held contexts block descriptor fetches the same way.
     - high
     - Fixed in bw_marb. When every entry of a lane at a port holds a held read and the lane offers a read of a context that is not held, one held read at that port is issued anyway and charged to its bucket, so the offered read is taken and issues within 100 cycles. A held read that reaches the head of its requester while the lane is stuck still delays the reads queued behind it there (listed in the known issues).
     - ``unit_marb.test_held_lane_other_context``: each of 12 ring reads of another context issues within 7 cycles of a ring lane full of held reads. No top-level test runs two weight loaders against a throttled context. ``top_ports.test_throttled_reads_beside_unlimited`` runs an unlimited context beside a context limited to 1 read beat per 16 cycles. It took the same 22,684 cycles before and after this fix, because its cause was the one traced in case P4 below, and it passes after that fix.
   * - S4
     - A retire correction is charged only when a work unit took at least twice its estimate, so work units that run up to 1.99 times their estimate are charged the estimate. The wait bound, stated in cycles, then grows to about 26,000 cycles at weight 1 (13,056 as stated), and an aggressor whose units run slowly takes more than its share of the aggregation engine (a victim at about 2.25 times solo against a hub aggressor at 1.37 times its estimate, by reasoning).
     - medium
     - Not fixed. The rule was chosen because the stretch of the fairness measurement (1.08 to 1.33 times, from memory latency and other contexts' reads) otherwise moves share from light to heavy contexts (8.8% share error). The known issues list the weakness.
     - ``top_targets.test_fairness_share`` (2.0%) and ``top_targets.test_victim_slowdown``; no test runs a slow aggressor.
   * - S5
     - Each change between joined and split mode waits 128 cycles with no issue, while split gives no more MACs than joined. A context of one short interval per 1,000 cycles beside a 500 to 128 layer idles the array 256 cycles per episode (74% use, against 100% for joined time sharing).
     - medium
     - Not fixed (listed in the known issues).
     - ``top_aggpath.test_mode_change_cost`` reports 43.7 cycles per vertex for 500 to 128 beside seven short intervals of another context (31.25 at the specified rate), about 340 cycles per short interval. No limit is specified. ``comb_split`` measures the rate of each pair alone.
   * - S6
     - In split mode a matrix of two passes has one weight half, so it is reloaded for every group and the load does not overlap compute (INT8 300 to 600 takes about 14,000 cycles per group against 3,000 joined, and reads 96,000 beats instead of 3,000 for 1,024 vertices).
     - medium
     - Not fixed (listed in the known issues).
     - ``top_aggpath.test_split_two_pass_matrix`` reports 211 cycles per vertex for 300 to 600 over 64 vertices, about half of its span beside another context (87.9 at the specified rate). No limit is specified. ``comb_split.test_split_streamed`` runs a matrix of three passes.
   * - S7
     - A context aborted after reading its burst and reopened with full buckets can read ``2 * depth`` beats in a span where the bound allows ``depth + rate * T / 16`` (128 against 116 at rate 4, depth 64).
     - low
     - The interface specification states that the read bound holds within one open period of a context.
     - ``unit_marb.test_reopen_full_buckets`` and ``top_isolation.test_reopen_full_read_bucket`` check the full bucket.
   * - S8
     - The known issues, the bw_comb and bw_pipe pages disagreed on whether split mode and hidden rows are built.
     - low
     - The documents were brought in line.
     - Not applicable (documents).
   * - S9
     - The scheduler uses the charge of the head seen in the previous cycle, so a load in the first cycle of a new head could use a stale charge.
     - low
     - No fault. A load needs the queue to have shown its head and not popped it in the previous cycle, and a queue changes its head only at a pop or a clear, so the registered charge is always the loaded head's.
     - ``unit_cmd.test_charge_new_head`` (214 loads, 36 of them two cycles after a pop and 177 in the first cycle after an empty queue).

Review of the third aggregation-path design
-------------------------------------------

The limit on engine time still owed, the row stream of bw_edge running ahead of its edge stream, the edge regions per slot, the kill items between bw_edge and bw_gather and the 384 read credits of bw_gather were reviewed on the revised unit pages and the interface specification before their RTL, by a reviewer who had no part in them and read no RTL. The reviewer worked full queues and fill tables, kills while rows run ahead, an interval change with rows of the next interval in flight, a slot geometry change, a reset in mid-traffic and the flen_in 500 wrap through the pages.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - On the target layer the owed-time limit keeps a context about two work units ahead of the engine, while the row stream must run about one interval (three units) ahead. Unit 4 is loaded only after units 2 and 3 have read their rows, so the ports idle about 1,180 and 1,100 cycles, and the measure reaches about 73% (at most about 78% with no table latency).
     - high
     - Partly fixed. A work unit whose row pass has ended is counted at half in the owed time (see the review of the revised scheduling rules below), and bw_edge streams a work unit whose rows fit one window in a single pass at four terms per cycle. A probe of dispatch, row-pass and retire times showed that the remaining gap lay in bw_edge, whose row passes ran one after another at the scan's rate, so the rows of unit 4 were requested only after the mostly resident rows of units 2 and 3 had been scanned. The row pass of single-window units closes it (review of the row pass below).
     - ``top_targets.test_port_utilization`` (69.7% on the merged design before the row pass, 88.4% with it).
   * - R3-2
     - A killed unit's last row transfer with ``win_last``, taken after its slot was freed and given to another unit, moves the released pointer of the reused slot, so the new unit's edges leave before their rows or old items leave as its edges.
     - high
     - A release entry marked dropped by the kill is popped without moving a pointer.
     - ``unit_edge.test_kill_row_shown``; ``top_rowahead.test_kill_half_reuse`` and ``test_kill_half_reuse_500``.
   * - R3-3
     - A dropped marker could leave bw_edge before the unit's last ``win_last`` row transfer was taken, so bw_gather counted a window that nothing retires: a window's edges used one window early, or the row stage of every context stopped on a pin.
     - high
     - bw_edge counts a window owed when its ``win_last`` row transfer is shown, and bw_gather retires a dropped marker's windows only once its row count is that far ahead.
     - ``unit_edge.test_kill_row_shown``, ``unit_gather.test_kill_marker_waits``, ``top_rowahead.test_abort_rows_ahead``.
   * - R3-4
     - The interval-closing marker of a killed context could reach the gather edge stage after another context's rows took the half that the kill freed, and clear that context's valid bits.
     - high
     - A marker of a killed context, dropped or not, retires its windows and never its interval (bw_gather page), because the kill already cleared the owner's half.
     - ``unit_gather.test_kill_half_reuse``, ``top_rowahead.test_kill_half_reuse``.
   * - R3-5
     - Rows of a killed context queued behind up to 2,048 rows of other contexts kept it busy for 2,048 to about 10,000 cycles against the quiesce limit of 1,500.
     - medium
     - Rows are dropped by work unit at the head of bw_edge's row queue, and a killed context's queued rows do not keep it busy.
     - ``unit_edge.test_kill_rows_queued``, ``top_rowahead.test_abort_behind_queued_rows`` and ``test_abort_behind_rows_500``.

The top-level tests written beside the review also found, on the design before it, that ``STATUS.QUIESCED`` of a killed context could set and clear again, because bw_gather and bw_edge held ``idle`` low for every context while a response queue held any beat, so a reopen in that gap was refused. Both units now count only a context's own beats, and a dropped marker does not keep bw_gather busy. The kill tests of ``top_rowahead`` read ``STATUS`` four more times after the first quiesced reading and check that the reopen takes effect.

Review of the revisions after the third build
---------------------------------------------

The revisions that follow the third build (the architecture's last list of decisions) were reviewed on the plan before their RTL, by reviewers who had only the requirements and the plan. This table keeps the case of that review that concerns faults.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3P-4
     - The held fault of a later layer had no end and one source. An abort while a fault was held left it to fault the next tenant after a reopen, and an error response to the read of the next descriptor went straight to the fault path and ended the running layer.
     - medium
     - Every fault report carries its layer (descriptor and colptr reads by their lane, bw_cmd's own faults by tag, other traffic by the count of dones). A fault of any source for a later layer is held, the earliest layer's first fault is kept, a kill, a reset or a reopen drops it, and an abort while it is held records ``ABORT``.
     - ``unit_host.test_held_faults`` (abort, reopen and reset with a fault held, the next use sees no fault); ``top_held_faults`` (each source during a running layer, abort, disable and reopen while held).

Review of the revised scheduling rules
--------------------------------------

The half count of a work unit whose row pass has ended and the retire correction that charges only the cycles beyond twice the estimate were reviewed on the revised interface specification and the bw_cmd, bw_edge, bw_gather and bw_agg pages, before their RTL was tested, by a reviewer who had no part in them and read no RTL. The reviewer worked a victim that becomes backlogged behind reported hub pieces and behind a dense aggressor whose units hit, one-term runs, a kill and a reset after a row-pass report, an interval change with the next interval's rows in flight, and corrections just below, at and above twice the estimate. The kill, the reset, the interval change and the dense aggressor showed no fault.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - The hub example on the bw_cmd page contradicted the owed-time rule. With two reported hub pieces a third piece is loaded at the first piece's first term, and after a short piece of 1,906 terms the next hub's piece of 4,096 is loaded at the first piece's row-pass report, about 4,100 more estimate cycles ahead of a newcomer than with whole charges.
     - medium
     - The page now gives the rule's result. The extra estimate stands on rows already resident, which the engine applies at twice the estimate's rate or faster, and it is listed in the known issues.
     - ``top_isolation_c.test_victim_after_hub_row_passes`` (1.22 times solo), ``top_targets.test_victim_slowdown`` (1.48).
   * - R4-2
     - The half count assumed two terms per cycle for every INT8 row of up to 256 bytes, but runs of one term that bw_gather cannot pair (``flen_in`` 100, rows of 129 to 256 bytes, runs of one parity) run at the estimate's rate.
     - high
     - The half count applies only where ``pad16(flen_in)`` is 16, 32, 64 or 128 and ``nv`` is at most the window height. The cases left where it undercounts are stated in the interface specification.
     - ``top_isolation_c.test_victim_single_term_runs`` (2.77 times solo, fails the same way with whole charges, listed in the known issues).
   * - R4-3
     - The wait bound in cycles said that a unit's engine time is at most twice its charge, which holds only with the correction counted at retire. A BF16 unit of ``flen_in`` 1,024 whose rows all miss takes more than twice its estimate before any correction.
     - medium
     - The specification states the bound for units that take the cycles of their charge, and that a longer unit lengthens the wait by the difference.
     - No test runs a slow-memory aggressor beside a waiting context.
   * - R4-4
     - The rounds ``k`` that a context needs after a correction counted only the corrections that arrive between two dispatches, not those collected and not yet applied.
     - low
     - ``k`` counts every pending correction.
     - ``unit_cmd.test_retire_correction`` (wait check), the bounded scheduler proof.
   * - R4-5
     - When the two estimates tie, the interface specification and the bw_cmd page disagreed on whether a correction applies.
     - low
     - A tie counts as aggregation-bound on both.
     - No directed test.

Review of BF16 on the INT8 array
--------------------------------

The move of BF16 onto the INT8 processing elements (2 x 2 clusters with a shared binary32 adder, two link cycles per ``k``, a format register per pair and BF16 in split mode) was reviewed on the interface specification, the microarchitecture document and the unit pages before its RTL was written, by a reviewer who had no part in it and read no RTL. The reviewer worked the schedule of one cluster through its hold windows, accumulator reads and the readout, and recomputed the rates. The schedule and the rates showed no fault. Timing and area were not checked in the review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The bound checker still required that BF16 never issues in split mode, so a BF16 interval beside an INT8 one of another context would fire it, and no test named BF16 in split mode, a split with one pair of each format, a format change of one pair while the other runs, or a kill or reset in a mixed split.
     - medium
     - The checker now requires that an issue reaches only pairs set to its format and that a pair changes format only after 128 quiet cycles with no tile in it. Unit tests were added for each case.
     - ``comb_split.test_split_bf16_beside_int8``, ``test_split_two_bf16``, ``test_split_join_switch_bf16``, ``test_split_kill_bf16``, ``test_split_reset_mixed``, ``test_split_rate_bf16``, ``comb_cluster.test_split_formats``, ``test_format_change``.
   * - C2
     - The unit page kept the rates, flip-flop counts, benches and the 80-cycle rule of the separate BF16 array as if they were results of the new design.
     - medium
     - Every figure on the page is from a run of this design or is marked as not measured, the benches and the checker are named after the new files, and the BF16 boundary test runs tiles of ``flen_in`` 16 and 17.
     - ``comb_cluster.test_tiles``, ``comb_bf16.test_bf16_sizes``.
   * - C3
     - The page gave the last write of a row as ``10 + v + j`` cycles after the last ``k`` reaches the array, which would put row 0 after its own readout. The count is from the issue of the last ``k``.
     - low
     - Text corrected.
     - ``comb_cluster.test_tiles`` (readout at ``76 + v``).
   * - C4
     - BF16 tiles of ``flen_in`` 17 to about 33 do not reach ``4 * flen_in`` cycles per tile, because a tile starts only with room for 32 rows in the 64-row sum FIFO and the rows of the tile before last leave one beat per cycle (BF16 17 x 128 about 86 to 102 cycles per tile against 68).
     - low
     - The sum FIFO holds three tiles of rows (96). BF16 17 x 128 and 24 x 128 meet the rate in the unit, and at the block since bw_post requests its write bursts ahead of their data.
     - ``comb_bf16.test_rate_bf16_17``, ``test_rate_bf16_24``, ``top_comb_rate``.
   * - C5
     - The page claimed that the input stage keeps up with the array at every row length. INT8 80 x 64 needs 96 input cycles per group against 84 array cycles, so it runs at 1,707 MACs per cycle, and so does any ``flen_in`` that is not a multiple of 32 with one output tile.
     - low
     - The claim is narrowed to the rate-test shapes and the one-tile case is listed as a weakness.
     - ``top_comb_rate.test_rate_int8_66_to_64`` and ``test_rate_int8_130_to_64`` (known failures, held by the row reads).
   * - C6
     - The combination latency in the interface specification was given for INT8 only.
     - low
     - The table gives both formats.
     - None (documentation).

Cases found by the edge, engine and layout work
-----------------------------------------------

These cases were found by the designers of the single-window pass of bw_edge, the continued pair run and the BF16 reorder window of bw_agg, and the unit layouts, by reasoning or by a bound checker, and were not part of an independent review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - In the single-window pass one cycle can carry the same row from two columns in lanes that are not neighbours, and the neighbour check of the windowed scan would send it twice.
     - high
     - Each lane's row is compared with every earlier lane.
     - ``unit_edge.test_window_rate`` and ``test_gcn_layer``, whose checker fails a row sent twice.
   * - E2
     - For a work unit with no window, the row-stream report ``m_rows_valid`` came after its marker.
     - medium
     - A live marker waits for its work unit's row-stream report.
     - ``bw_edge_checker`` in ``unit_edge.test_empty_and_dedup`` and ``test_hub_pieces``.
   * - E3
     - A planned overlap of the next work unit's column pass would keep a killed context busy for about 6,200 cycles while its unit waits in the column pass, past the 1,500-cycle limit.
     - high
     - The overlap is not built. The bw_edge page states that such a slot must be freed at once on a kill.
     - No test, because the overlap is not built.
   * - E4
     - A BF16 run of two chunks that continues in the accumulators could see another run close between its two chunk items, so the engine took chunk 0 as continued and chunk 1 as a partial row.
     - high
     - A continuing run opens alone, and no other run closes before its first term has left the reorder window.
     - ``agg.test_bf16_max_special`` (found it), ``agg.test_bf16_interleave``.
   * - E5
     - The swap of a continued pair run adds a path from every upper core's lane sums into the lane adders of the lower core eight places below it.
     - medium
     - Not fixed. Keeping each run in the half where it started and routing operands in the fold would remove it.
     - ``make synth UNIT=bw_agg_core`` (-125.7 ps on 210 endpoints, -53.8 ps on 27 before).
   * - E6
     - Unit synthesis of bw_gather, and ``make synth``, stopped at the memory limit on the read staging array of bw_gather (12 x 1,024 bits written from four ports).
     - medium
     - The synthesis script raises its memory limit so that the array is built from registers.
     - ``make pnr UNIT=bw_gather PNR_LAYOUT=0``.
   * - E7
     - The read staging path of bw_gather misses the clock by 3.9 ns in the synthesis estimate of the reduced unit.
     - high
     - Not fixed.
     - ``make pnr UNIT=bw_gather PNR_LAYOUT=0``.

Cases found by the port and scheduling tests
--------------------------------------------

These cases came from top-level tests written from the specification and were traced in the RTL by the unit's designer. The specification decided which side was fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - After a 400-cycle stall of port 0, three reads already chosen and a batch formed in the stall led the release, and a check that set aside one read behind the one offered failed a legal order.
     - medium
     - No fault in bw_marb. The specification states the chosen places (the read on AR and two behind it, the burst on AW and one behind it, one request not yet taken by the tracker) and that a batch forms in the cycle after the tracker takes the last request of the previous one, stalls included. The tests set aside exactly those.
     - ``top_ports.test_class_order_full_queue``, ``test_class_order_after_stall`` (fails with the class order reversed in the testbench), ``unit_marb.test_batch_forms_in_stall``.
   * - P2
     - With ``AGING`` 8 a burst waiting in the AW slice left among aged reads, which the test took for a write going before aged reads.
     - low
     - The burst is one of the two that the specification lets stand behind AW. A checker assertion holds aged reads before bursts in bw_marb.
     - ``top_ports.test_aging_reads_before_writes``, ``bw_marb_checker`` (``aged_reads_before_writes``).
   * - P3
     - The specification did not say whether the bank rotation continues from one batch to the next, or whether a read held on AR stops a write on AW.
     - low
     - Both are stated in "Order of requests at a port": the rotation continues across batches and classes, and a held read stops the port's choice after the places behind AR are full.
     - ``unit_marb.test_bank_rotation_across_batches``, ``unit_marb.test_read_held_stops_writes``, ``top_ports.test_read_held_beside_write``; ``top_ports.test_bank_rotation_across_batches`` checks the rotation and is listed in the known issues for a failure that is not in the order.
   * - P4
     - A context limited to 1 read beat per 16 cycles loads 500 by 128 weights in about 15,500 cycles. Its small interval released its half once its rows were read and kept its combination side while it waited for weights, so an unlimited context's layer was aggregated into that half and queued on the same side behind it (2.91 times solo). The two weight loaders share one read lane, and the limited loader's read held there blocked the other loader.
     - high
     - A side keeps its half until the weights of the interval's first job are resident, so bw_pipe places the next interval in the other half, and a loader offers a read only while its context has free read beats in bw_marb.
     - ``top_ports.test_throttled_reads_beside_unlimited`` (1.02 times solo), ``comb_split.test_limited_load_beside_open``.
   * - P4 (second case)
     - A read-limited context could still hold both halves: a new interval of it was dispatched while its previous one waited in bw_comb for weights read at its rate, because its bucket refilled to a work unit's need before those reads were done.
     - medium
     - A context with a read rate is kept to one half with rows, as one with a write rate is. An interval of hub pieces before the last has no rows and does not count (see case L12).
     - ``top_release_f.test_limited_weights_wait_beside_unlimited`` (the requirements' context settings, 500 by 128 weights, 1.48 times solo beside it), the ``ivopen_limited_one_half`` assertion of ``bw_cmd_checker``.
   * - R3P-3
     - A work unit's worst-case beats exceed the requirements' ``rd_burst`` of 512 at ``flen_in`` 500. This is no fault of the design, because a read-limited unit is dispatched at ``min(B + 8, depth)`` and the planner lowers its cap to the bucket.
     - low
     - None needed. The completion of such a layer is bounded by its solo time plus the refill of every reservation and unreserved read at its rate (bw_cmd page, "Completion bound of a read-limited layer").
     - ``top_release_f.test_example_context_rows_miss`` (0.73 of the bound, 1.28 times solo); the requirements' full example is ``top_long.test_requirements_example`` outside ``make test``.
   * - P5
     - A read-limited turn that cannot reserve its next work unit held the other contexts while it waited for its refill.
     - medium
     - The turn ends when the bucket cannot hold the unit's worst-case beats, and a read-limited context keeps beats for the next unit of its open interval.
     - ``unit_cmd.test_read_limited_turn_yields``, ``top_ports.test_read_limited_turn_beside_unlimited`` (1.01 times solo).
   * - P6
     - A context is killed while bw_gather shows its feature read on ``m_rd_*`` to a stalled port. bw_gather withdrew the read and loaded the next fetch job in its place, which broke the handshake to bw_mpu and could swap the request for another context's read.
     - high
     - An offered read stays offered and unchanged until it is taken. A read of a killed context that is taken uses no credits, and its beats are dropped like the context's other beats.
     - ``unit_gather.test_kill_offered_read``, the ``read_hold`` assertion of ``bw_gather_checker`` in ``top_ports.test_bank_rotation_across_batches``.
   * - P7
     - A context is killed while its edge transfer shown to bw_gather ends inside a run. The dropped marker of the killed work unit follows the open run, and the bound checker of bw_edge flagged it and then the next unit's first run.
     - low
     - No fault in the RTL: the bw_edge page lets a shown transfer stay until taken, and bw_gather drops both the cut transfer and the dropped marker. The checker now accepts a dropped marker of the open run's context and closes the run at every marker.
     - ``unit_edge.test_kill_run_shown``, ``top_features_b.test_random_feature_mix``.

Cases found by the reduced sizes and the release probe
------------------------------------------------------

These cases were found while the units were given their reduced sizes, by the reduced-size bench ``top_reduced`` and by the release probe ``top_release``, which were written from the specification without reading the RTL. Each was traced in the RTL by the unit's designer or by the integrator, and none was part of an independent review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - On the reduced block, an INT8 MEAN layer of 300 vertices whose sources spread over the whole layer gave wrong rows 0 to 255, and one of 2,100 vertices with self loops stopped reading and never wrote. bw_cmd cut work units only at the interval size, while the reduced bw_edge holds at most 128 vertices per work unit.
     - high
     - bw_cmd also cuts a work unit at ``BW_EDGE_COLUMNS`` vertices, which never fires before the interval ends at full size.
     - ``top_reduced.test_sources_over_many_windows``, ``top_reduced.test_spread_mean_self_loops``.
   * - L2
     - Two weight planners of bw_comb that wait on the same weight half both turned to the other half when it became free, in the same cycle, and back in the next, so neither ever loaded (streamed matrices on both sides of the reduced array).
     - high
     - Side 0 turns first. The case can also arise at full size, where no test met it.
     - ``comb_unit_b.test_streamed``, on the reduced array in ``make test``.
   * - L3
     - A layer whose last write burst is answered SLVERR was reported complete by bw_post, because the response reaches its write count before the fault's kill reaches it. bw_host dropped the completion in the runs that showed it, so only the bound checker of bw_post saw it.
     - high
     - bw_post takes the error flag of the write response and holds back the completion of that context until the kill clears it.
     - ``post_unit.test_write_error`` (fails without the fix), ``top_release``.
   * - L4
     - A fault in mid-layer and a reopen within 190 cycles left the bound checker of bw_gather waiting for the killed window's last row, so it flagged the next transfer of any context.
     - low
     - No fault in the RTL: bw_gather keeps no window state beyond its two transfer registers and retires a killed head. The checker forgets a killed window at its kill.
     - ``top_release`` (seed 3 and the long bench's seeds 108, 121, 122, 130, 131 and 136).
   * - L5
     - A bad colptr pointer in the next descriptor faulted the context with WINDOW while the layer before it was still running, and that layer never completed. bw_cmd fetches and plans the next descriptor once the running layer's last work unit is dispatched.
     - medium
     - A fault of a later layer is held until the earlier layers of the context have written their records, then raised with its own code and address (interface specification, Faults of a later layer). bw_cmd tags its faults and its descriptor and colptr reads with their layer, bw_mpu and bw_rob report the lane or requester of a fault, and bw_host holds the fault and stops the context's next layer and record meanwhile.
     - ``unit_host.test_held_faults``, ``unit_cmd.test_fault_layer``, and the top-level tests of each fault source in ``top_held_faults``; ``top_release`` seed 3.
   * - L6
     - ``s_feat_ready`` of bw_agg was formed in the same cycle from the offered item's destination through the reorder window and the scout, an input-to-output path that the unit port budgets do not cover (-155 ps in the reduced unit synthesis).
     - medium
     - A two-entry register slice at the feature port.
     - ``agg``, ``agg_reduced``, ``top_aggpath``, ``make pnr UNIT=bw_agg``.
   * - L7
     - With the slot lookup of bw_gather registered for timing, an edge could see a slot as ready from before the fill that its window started.
     - high
     - The edge stage compares with the previous cycle's row count.
     - The isolation check of ``bw_gather_checker`` in ``unit_gather`` and ``unit_gather_reduced``.
   * - L8
     - The row places of a bw_gather entry were formed when it loaded and could go stale on a slot geometry change.
     - high
     - The places are formed again every cycle, and a geometry change happens only with no window open, at least four cycles before the next window opens.
     - ``unit_gather.test_geometry_and_isolation``.
   * - L9
     - The single-window pass and the windowed run of bw_edge formed the next rowidx read address from the RAM's own output, a loop that missed by 999.6 ps in a unit synthesis of the reduced unit.
     - medium
     - Both read their RAMs at the cursor's beat, so the read address comes from registers. The step logic before and after was proved equal by an equivalence check of the open tools, run by hand.
     - ``unit_edge.test_dense_rate`` (3,537 cycles against 3,555), ``make pnr UNIT=bw_edge`` (+46.7 ps at WC).
   * - L10
     - Every unit input that lands on a register missed hold by the clock tree latency under the old port constraints, so the flow added tens of thousands of hold buffers.
     - low
     - The ports are timed against a virtual clock with a source latency of 155 ps, and hold carries 20 ps of uncertainty instead of 50.
     - ``make pnr UNIT=bw_rob`` (879 hold buffers, 16,129 before).
   * - L11
     - Register-file pin columns left router shorts against the macros' M4 supply straps in bw_cmd, bw_gather and bw_pipe.
     - medium
     - ``pnr/macro_snap.tcl`` also blocks M5 over the two tracks inside each pin column.
     - ``make pnr UNIT=bw_cmd``, ``UNIT=bw_gather`` and ``UNIT=bw_pipe`` (0 router violations each).

Review of the row pass
----------------------

The row pass of bw_edge and the keep rule of bw_gather were reviewed on the bw_edge, bw_gather and bw_cmd pages, the microarchitecture document and the interface specification before their RTL, by a reviewer who had no part in them and read no RTL. The reviewer worked a hub-first interval after another context's interval on the same half, the target layer's timeline, a layer with ``nv`` above ``H`` beside a kept half, a kill between the release entry and the last row, a unit with no term and rows repeated across beats. The cases of the review of the third-build revisions that the row pass must meet (R3P-1, R3P-2 and R3P-5 of the plan's review) are listed with them.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3P-1
     - flen_in 500 (``H`` = 256): a younger work unit's pass hits row 100 and pins slot 100 for its own window, while an older unit's later window needs row 612 in the same slot, so the older window waits for a younger one (also across contexts of one shape).
     - high
     - Every claim reaches bw_gather in the order of the row queue, which is dispatch order, so no younger window claims a slot ahead of an older one. Windowed units keep the rows of the scan and wait for their turn in the row queue.
     - ``top_rowahead.test_two_unit_500_wrap`` (two contexts, two work units each, sources over three windows of slots), ``test_eight_contexts_one_shape``, ``unit_edge.test_wrap_slots``.
   * - R3P-2
     - The current interval's pins could hold back the next interval's misses on the target layer.
     - high
     - No fix needed. A probe of ``top_targets.test_port_utilization`` counted no cycle in which a row of either interval waited on a pinned slot, because the half offset of bw_gather puts the two intervals of a layer with ``nv`` = ``H`` in disjoint slots, so no separate slot sets were made.
     - ``top_targets.test_port_utilization`` (figure in the known issues).
   * - R3P-5
     - Sixteen indices per rowidx beat against a single-port tag RAM fall to about 2.7 per cycle.
     - medium
     - The row pass checks a claims bitmap of the interval in flops, 16 lookups per cycle, and sends only rows that no earlier unit of the interval sent, so resident rows write nothing.
     - ``unit_edge.test_row_pass_rate`` (258 beats in 264 and 265 cycles against a limit of 299).
   * - E1
     - The bitmap was cleared only by a unit with ``IV_FIRST`` that took the row pass. An interval that opens with hub pieces after another context's interval on the same half keeps the old bits, so a later unit skips a row that the new interval never fetched, and its edge waits on an invalid slot or reads another context's row.
     - high
     - A half's bitmap is cleared when the row queue's turn reaches any unit with ``IV_FIRST`` on it, whatever makes its rows, both are cleared past a dropped unit, and both are reset.
     - ``unit_edge.test_claims_clear_hub_first`` (fails when the clear is limited to row-pass units).
   * - E2
     - The page's own estimate (span 5,770 to 5,870 cycles) does not reach 85%, the limit was given from two beat counts, and the page cited a measurement that did not exist.
     - high
     - Accepted. The page gives one limit from the requirement's 85% and the build's beat count, and the chain after the dispatch of the second interval's second unit. The first build of the row pass measured 83.0%. The second attempt reads each rowidx beat as soon as it is written, which takes the row passes off that chain, and measures 88.4%.
     - ``top_targets.test_port_utilization``.
   * - E3
     - The unit bench and the checker required every source of a window to be sent in that window, and no test covered the row pass.
     - medium
     - The model and the checker accept a row sent by an earlier unit of the interval, and tests were added for the rate, the clear, kills, faults and reset with several row passes open.
     - ``unit_edge.test_row_pass_rate``, ``test_claims_clear_hub_first``, ``top_rowahead.test_abort_passes_open``, ``test_fault_passes_open``, ``test_reset_passes_open``, ``test_kill_beside_other_pass``, ``test_row_range_in_row_pass``.
   * - E4
     - A miss of a layer with ``nv`` above ``H`` on the other half now waits for the kept interval to retire instead of for one window's pin, and the rows behind it wait too.
     - low
     - Accepted as a weakness and listed. The victim and fairness tests were run again with the rule. The rule itself is needed for exact results: with it taken out, ``test_keep_other_half`` gives 346 wrong output bytes of the kept context.
     - ``top_targets.test_victim_slowdown``, ``test_fairness_share``, ``top_rowahead.test_keep_other_half``.
   * - E5
     - The page left open when the release entry is pushed (before a kill, for a unit with no term) and whether a beat sees the previous beat's bits and the clear.
     - low
     - The entry is pushed with the ``win_last`` group only, never on a kill or for a unit with no term, and each beat reads the bitmap after the previous beat's sets and after the clear.
     - ``unit_edge.test_empty_and_dedup``, ``test_kill_rows_queued``, ``test_row_pass_rate``.
   * - E6
     - Sums and counts on the pages disagreed, the bw_cmd page still called the row pass not built, and the new RAM and flops were in no cost list.
     - low
     - The bw_edge page was corrected and lists the cost. The bw_cmd page is left to its owner and the stale sentence is listed in the known issues.
     - None (documents).
   * - E7
     - A row-pass unit of ctx 1 (flen_in 500, ``H`` = 256, 3,840 terms) is followed by a row-pass unit of ctx 2 (flen_in 16, ``H`` = 2,048) whose edges cover all 2,048 rows. The row pass fills the row queue with the second unit's rows, which bw_gather holds at the geometry change until the first window retires. The scan's edge pushes for the first unit still waited for row queue space, so the first window never retired and the unit hung with 2,416 of 3,841 edge items out.
     - high
     - The scan no longer waits for row queue space, the release queue or the dedup stage while the row pass owns its unit, because it writes nothing to those queues for that unit. The bw_edge checker now accepts a row sent earlier in the interval only for windows of row-pass units.
     - ``unit_edge.test_row_pass_geometry_change`` (hangs on the design before the fix, both markers in 2,908 cycles after it).
   * - L12
     - Release probe seed 127: a context limited to 8 read and 8 write beats per 16 cycles (depth 256), aborted and reopened among six running contexts at ``WU_CAP`` 16, took 138,434 cycles for two layers that a fresh context finishes in about 6,500. A trace of its dispatches found two causes. While the others ran it was eligible but without a turn most of the time, because each of its turns ended after one or two hub pieces by the keep rule. Alone, each interval closed after two pieces (``B + K`` of a piece is 181 of 256), and its write rate made the next interval wait for the previous one's half, so every pair of pieces went through the whole pipeline in turn. No state left by the abort and reopen was involved.
     - high
     - An interval of hub pieces before the last has no rows and no longer keeps a rate-limited context from its other half, and a read-limited context with no other context eligible keeps such an interval open past its keep threshold. The first cause is not fixed (see the known issues).
     - ``top_release_d.test_reopened_limited_hub_pieces`` (the seed's shape on its port timing, 0.96 of its bound of solo time plus the refill of its needs; 55,791 cycles, 1.44 of the bound, when only the half rule was changed), ``top_release_c.test_release_probe_seed_127`` (done at cycle 118,338 of its 120,000-cycle watchdog, 138,434 before).
