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
     - bw_comb runs the second pass of a chained layer over the hidden rows, and bw_pipe stores and reads them (unit benches ``comb_chain`` and ``pipe``), but bw_post neither writes hidden rows nor reports ``m_hdone_valid``, so bw_gnn ties those inputs low. bw_post takes the first pass for the whole layer, writes the hidden values to ``x_out`` and completes the layer, so the outputs are wrong, and bw_comb keeps the interval's half, waiting for the report, until the context is aborted or the block is reset.
   * - ``top_features.test_bf16_gcn``, ``top_features.test_bf16_max_specials``
     - bw_comb runs BF16 layers bit-exact against the model (unit bench ``comb_bf16``) and sends binary32 sums, but bw_post still applies the INT8 post processing to them.
   * - ``top_targets.test_port_utilization``
     - The target is 85% of aggregation cycles and the measured figure is 21.0%. Rows are reused within an interval, so the layer needs only about 9,525 beats, and the gather unit passes at most one edge per cycle, so the ports idle while the lanes work. The second review estimates a ceiling near 78% with one INT8 element per lane per cycle.
   * - ``top_targets.test_fairness_share``
     - The target is 5% of each weight share over 40,000 cycles and the worst measured error is 7.5%, for a weight-1 context. At ``WU_CAP`` 64 a weight-1 context gets about 22 work units in the window, so one work unit is 4.4% of its share. The unit bench's ``unit_cmd.test_fairness``, which counts dispatched edges directly, measures 2.63%.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - State
   * - Chained layers (GIN MLP) in bw_post
     - bw_post does not write hidden rows or report them, see above. The combination engine and the hand-off buffer are built.
   * - BF16 post processing
     - Not connected in bw_post, see above. BF16 combination is connected.
   * - Split mode of the systolic array
     - Not built. The four modules always run joined, so two contexts never combine at once, bw_pipe has one row-read path, and the tile beats of two intervals never interleave on ``m_tile_*``.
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
* bw_comb keeps the BF16 cluster array, 32 BF16 input lanes and 16-bit activation banks beside the INT8 path instead of sharing it. The area has not been measured.
* A chained interval waits for the hidden-row report without a time limit, and only a kill of its owner ends the wait. While it waits with the other half also held, no new interval can be aggregated.
* bw_pipe relies on bw_post to write every granule of ``pad16(hidden)`` of each hidden row. A granule that is never written shows the half's earlier contents.
* No mutant rows cover the BF16 and chained-layer logic of bw_comb and bw_pipe, because no draw has been made since it was added.
* The scheduler's in-flight limit counts aggregation estimates only, so an aggressor whose work units are bound by combination is not limited, and the victim test passes with a margin of 8% (2.02 against 2.2).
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
