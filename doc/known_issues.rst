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
     - Chained layers (``mlp_next``) are not built. The pair is validated and the ring head passes both entries, but the second layer does not run, so the pair runs as one plain layer and its outputs are wrong. A hidden-row path from bw_post into the aggregation buffer is needed. The chained descriptor now travels in ``BW_WUI_DESC2`` of every work unit of the pair.
   * - ``top_features.test_bf16_gcn``, ``top_features.test_bf16_max_specials``
     - BF16 layers are not connected through combination and post processing. The aggregation engine produces BF16 rows that match the model, and the BF16 reciprocal, multiplier, input lane, clustered array and post lane exist with unit tests of their own, but bw_comb and bw_post still run every layer through the INT8 path.
   * - ``top_targets.test_port_utilization``
     - The target is 85% of aggregation cycles and the measured figure is 21.0%. Rows are reused within an interval, so the layer needs only about 9,525 beats, and the gather unit passes at most one edge per cycle, so the ports idle while the lanes work. The second review estimates a ceiling near 78% with one INT8 element per lane per cycle.
   * - ``top_targets.test_fairness_share``
     - The target is 5% of each weight share over 40,000 cycles and the worst measured error is 36.9%, for a weight-1 context (7.5% before the aggregation estimate moved to four terms per cycle). The aggregation engine of this branch still runs at about one term per cycle, so units bound by their aggregation estimate are charged about four times their estimate at retire while units bound by their combination estimate are not, and the units of this test sit on the border between the two. At ``WU_CAP`` 64 a weight-1 context also gets only about 22 work units in the window, so one work unit is 4.4% of its share. The unit bench's ``unit_cmd.test_fairness``, which counts dispatched edges directly, measures 1.2%.
   * - ``top_targets.test_victim_slowdown``
     - The target is 2.2 times the solo time and the measured ratio is 4.01 (6,738 cycles alone, 27,052 with the aggressor), against 2.02 before the estimate moved to four terms per cycle. The in-flight limit of 4,096 cycles of charge now admits four of the aggressor's hub pieces of 4,096 terms (1,024 cycles of estimate each) before the victim arrives, and the engine of this branch takes about 4,096 cycles for each, so about 16,000 cycles of aggressor work sit ahead of the victim. The test is expected to pass again once the aggregation engine runs at four terms per cycle; it was not run with that engine.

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
   * - Two INT8 elements per lane per cycle
     - The second review's case 6 is open.
   * - Synthesis, timing and layout of the whole block
     - ``make synth`` and ``make pnr`` are not set up and fail with a message that says so.

Weaknesses
----------

* bw_agg holds about 181,000 flip-flops, mostly the row accumulators.
* The scheduler's in-flight limit counts charge, which is an estimate, so an engine slower than its estimate puts more real engine time ahead of a newcomer than the limit (see ``top_targets.test_victim_slowdown`` above).
* A read-limited turn whose next work unit cannot be reserved while its interval is open waits for the refill and holds the other contexts, because only a work unit can close an interval. It happens only when the same context's descriptor, colptr or weight reads took the free beats after its previous load.
* Held ring, plan and weight reads of throttled contexts occupy lane entries in bw_marb. Four of them on one lane and port stop that lane for every context until the buckets refill.
* A read-limited context's own weight and colptr reads can take every refilled beat while its next work unit waits for its whole need, which slows only that context.
* Weight reads of a read-limited context wait for its bucket. bw_comb takes intervals in order, so while it waits for those weights the intervals of other contexts queue behind it and the array idles. This was found by reasoning and was not measured.
* No top-level test of the project runs a read-limited context, so the bound of a work unit's read beats (``RD_BEATS``) is checked against bw_edge and bw_gather only by one probe run outside the project: a context of rate 8 and depth 512 ran a 300-vertex INT8 layer (128 to 64) beside an unlimited context, both outputs matched the model, the arbiter's checker saw no edge or gather beat beyond the reservations, and the context read at most 704 beats in any 1,024 cycles (bound 1,024) and 1,897 in any 4,096 (bound 2,560).
* The write rate is kept only between work units: writes are never held, so a work unit's writes may take the write level far below zero.
* The column pass of bw_edge does not overlap the previous work unit, and bw_edge takes about 1.5 cycles per term.
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler covers kills, layer ends and read reservation only to depth 10; the unbounded proof ties them off because it did not finish with them in 27 minutes. The unbounded proof took 7 minutes under ``make formal`` (all proofs 7.5 minutes) but 23 minutes in another run on a busier machine, so its run time varies widely. Both leave out retire corrections: a positive correction returns charge the engine did not use, so a context may dispatch more than one turn's credit in a round and the bound holds in engine cycles, not in charge. It proves the bound in charge only, so a read-limited turn that waits for its refill is not covered in cycles. The window proof of bw_mpu is bounded at depth 8, for one lane and for the unit.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* Timing of the whole block at 425 MHz has not been measured. Units were synthesized alone while they were designed, which is no sign-off figure.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* bw_host keeps one completion record in flight per context with four more queued; a fifth queued completion of one context would be lost.
* No window that wraps past the top of the 48-bit address space is detected.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags.
