Known issues
============

Every failing test, missed target, missing feature and known weakness of the design as it stands is listed here with its reason. A failing test stays in its bench and is named in that bench's ``_KNOWN_FAIL`` list, so ``make test`` reports it without failing. A listed test that starts to pass fails ``make test`` until it is taken off the list.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test or target
     - Reason
   * - ``top_features.test_gin_chain``
     - Chained layers (``mlp_next``) are not built. The pair is validated and the ring head passes both entries, but the second layer does not run, so the pair runs as one plain layer and its outputs are wrong. A hidden-row path from bw_post into the aggregation buffer and the chained descriptor in the work-unit info are needed.
   * - ``top_features.test_bf16_gcn``, ``top_features.test_bf16_max_specials``
     - BF16 layers are not connected through combination and post processing. The aggregation engine produces BF16 rows that match the model, and the BF16 reciprocal, multiplier, input lane, clustered array and post lane exist with unit tests of their own, but bw_comb and bw_post still run every layer through the INT8 path.
   * - ``top_targets.test_port_utilization``
     - The target is 85% of aggregation cycles and the measured figure is 21.0% (9,525 beats over 22,701 cycles). In the top level ``bw_edge`` still sends one edge per transfer at about 1.5 cycles per term, which sets the pace. Measured alone, ``bw_agg`` applies 3.32 terms per cycle on a dense work unit (``agg.test_gcn_rate``) and ``bw_gather`` sends 2.05 terms per cycle from resident rows (``unit_gather.test_read_rate``), against about 3.3 that the layer needs. The row stream of one row per cycle bounds the layer near 2.3 terms per cycle, see the weaknesses below.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - State
   * - Chained layers (GIN MLP)
     - Not built, see above.
   * - BF16 combination and post processing
     - Built and unit-tested as separate modules, not yet connected, see above.
   * - Split mode of the systolic array
     - Not built. The four modules always run joined, so two contexts never combine at once.
   * - Independent output-buffer regions
     - The output buffer drains groups in arrival order, so a context whose writes are throttled holds up the others (DR-03).
   * - Token reservation at dispatch
     - The second review's case 4 is open: a debt floor either stalls every tenant behind one unit or lets a context read above its rate.
   * - Two INT8 elements per lane on long rows
     - INT8 rows of up to 256 elements take 512 elements per cycle through the fold. Longer INT8 rows still take one 256-element chunk per cycle.
   * - Beats of several destinations
     - A beat of ``bw_gather`` holds terms of one destination run only, so short runs leave INT8 lanes idle.
   * - Sampled hub pieces
     - A sampled layer whose ``samples + 1`` exceeds ``WU_CAP`` is cut into pieces that bw_edge does not handle.
   * - Synthesis, timing and layout of the whole block
     - ``make synth`` and ``make pnr`` are not set up and fail with a message that says so.

Weaknesses
----------

* bw_agg holds about 280,000 flip-flops, the earlier 181,000 and about 99,000 that the fold added (a count of register declarations, not a synthesis report). Most of the rest are the row accumulators, partial-row words and the input queue.
* bw_gather forms a beat only from the edges of one transfer, so a transfer split by a bank conflict or a run boundary leaves the rest of its edges to a beat of their own. On resident rows of 128 bytes it sends 2.05 terms per cycle (``unit_gather.test_read_rate``, dense case), below the 3.3 terms per cycle that the port-utilization target needs.
* The row stage of bw_gather, like the row stream of bw_edge, takes one row per cycle. The target graph of the port-utilization test has about 1,770 distinct rows per work unit of 4,096 terms (an estimate for random sources), so the rows alone take about 8,000 cycles of the layer, against the 5,600 cycles that 85% needs.
* bw_agg runs sparse work units near one term per cycle (0.97 in ``agg.test_gcn_rate``), because every run of about one term reads its partial row and writes it back, and bw_pipe takes one partial read and one row write per cycle.
* The INT8 fold and the new aggregation lane have not been synthesized, so their timing at 425 MHz is unmeasured.
* With line coverage on, the Verilator build and run of the ``agg`` bench took 18 minutes with two build jobs on a loaded machine, past the earlier 900-second limit, so ``agg_TIMEOUT`` is now 2,400 seconds. The bench then covers 98.9% of the lines and 98.3% of the branches of bw_agg, and ``unit_gather`` covers 99.3% and 100% of bw_gather, each measured on its own bench. The whole ``make coverage`` target was not run.
* In the top level, bw_edge still sends one edge per transfer, on lane 0 of the gather unit's four-lane input, so every beat holds one term there.
* The scheduler's in-flight limit counts aggregation estimates only, so an aggressor whose work units are bound by combination is not limited, and the victim test passes with a margin of 14% (1.89 against 2.2).
* The column pass of bw_edge does not overlap the previous work unit, and bw_edge takes about 1.5 cycles per term.
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler leaves out debt, retire corrections, kills and layer ends. The window proof of bw_mpu is bounded at depth 8, for one lane and for the unit.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* Timing of the whole block at 425 MHz has not been measured. Units were synthesized alone while they were designed, which is no sign-off figure.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* bw_host keeps one completion record in flight per context with four more queued; a fifth queued completion of one context would be lost.
* No window that wraps past the top of the 48-bit address space is detected.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags.
