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
     - The target is 85% of aggregation cycles and the measured figure is 21.0%. Rows are reused within an interval, so the layer needs only about 9,525 beats, and the gather unit passes at most one edge per cycle, so the ports idle while the lanes work. The second review estimates a ceiling near 78% with one INT8 element per lane per cycle.
   * - ``unit_edge.test_sparse_rate``
     - bw_edge should stream the 4,096 terms of a sparse work unit (1,024 columns of degree 4 over 2^20 rows) at four per cycle after a fixed start. It takes 13,438 cycles from the first edge to the marker against a limit of 1,126, because windows are still formed one at a time at four to five cycles each and this work unit has 2,758 windows. The sort of each work unit's edges by source row that would remove the per-window cost is not built.
   * - ``unit_gather.test_pins_and_lengths``
     - The bench takes its slot count from the window height of ``dv/units/edge/edgeorder.py``, which follows the new input-buffer geometry (a slot stride of ``R`` beats for rows whose length is a multiple of 64 bytes). bw_gather still uses ``R + 1`` beats for every row, so for such rows it has half the slots that the bench expects and fetches more rows (3,433 against 3,428).
   * - ``top_targets.test_fairness_share``
     - The target is 5% of each weight share over 40,000 cycles and the worst measured error is 7.5%, for a weight-1 context. At ``WU_CAP`` 64 a weight-1 context gets about 22 work units in the window, so one work unit is 4.4% of its share. The unit bench's ``unit_cmd.test_fairness``, which counts dispatched edges directly, measures 2.63%.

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
   * - Two INT8 elements per lane per cycle
     - The second review's case 6 is open.
   * - Sampled hub pieces
     - A sampled layer whose ``samples + 1`` exceeds ``WU_CAP`` is cut into pieces that bw_edge does not handle.
   * - Synthesis, timing and layout of the whole block
     - ``make synth`` and ``make pnr`` are not set up and fail with a message that says so.

Weaknesses
----------

* bw_agg holds about 181,000 flip-flops, mostly the row accumulators.
* The scheduler's in-flight limit counts aggregation estimates only, so an aggressor whose work units are bound by combination is not limited, and the victim test passes with a margin of 8% (2.02 against 2.2).
* The column pass of bw_edge does not overlap the previous work unit. On the dense case of ``unit_edge.test_window_rate`` the column passes take 2,063 of 9,916 cycles.
* ``m_row_*`` carries one row per transfer and a window's edges follow its last row. On the requirements' port-utilization graph a work unit holds about 2.2 terms per distinct row, so the row stream limits bw_edge to about 2.2 terms per cycle there. In ``unit_edge.test_window_rate`` the 8,294 window rows take 8,294 of the layer's 9,916 cycles.
* The path that picks the four lanes of a bw_edge run, from the rowidx RAM output through the row compares, the self-edge placement and the dedup bitmap to the next read address, has not been timed.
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
