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
     - Chained layers (``mlp_next``) need the second pass in bw_comb and the hidden-row port of bw_pipe. bw_post has its side (``s_tile_pass``, ``m_hw_*``, ``m_hdone_*``), but at the top level ``s_tile_pass`` is tied low and ``m_hw_*`` goes nowhere until the other side is wired. Every beat of a chained layer is therefore a hidden beat, nothing is written to memory and the layer never completes, so the test ends at its cycle watchdog.
   * - ``top_features.test_bf16_gcn``, ``top_features.test_bf16_max_specials``
     - BF16 combination is not connected in bw_comb, which still runs every layer through the INT8 path and sends INT32 sums. bw_post applies the BF16 post processing to them as binary32, so the outputs are wrong. The aggregation engine produces BF16 rows that match the model, and bw_post's BF16 path matches it in ``post_unit``.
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
   * - Chained layers (GIN MLP)
     - bw_post's side is built and unit-tested. The second pass in bw_comb and the hidden rows in bw_pipe are not connected, see above.
   * - BF16 combination
     - Built and unit-tested as separate modules, not yet connected in bw_comb, see above. BF16 post processing and readout are connected in bw_post.
   * - Split mode of the systolic array
     - Not built. The four modules always run joined, so two contexts never combine at once.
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
* The column pass of bw_edge does not overlap the previous work unit, and bw_edge takes about 1.5 cycles per term.
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler leaves out debt, retire corrections, kills and layer ends. The window proof of bw_mpu is bounded at depth 8, for one lane and for the unit.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* Timing of the whole block at 425 MHz has not been measured. Units were synthesized alone while they were designed, which is no sign-off figure.
* In bw_post, a context in write debt whose output-buffer region is full holds the shared tile stream, and with it the other interval in split mode, until its bucket refills. A group of more than 512 buffer beats waits for both regions to drain and would deadlock behind an interleaved interval of the other half. Two intervals of one context must not be interleaved, or the readout fold order breaks. None of these cases has a test.
* bw_post starts no burst of a context in write debt, but bw_marb may still hold an offered burst below its debt floor when a completion record of the same context pushes the bucket down, and the writer then waits for the refill.
* A BF16 readout beat takes about 11 cycles per 32 elements in bw_post (estimated from its stages, not measured), and a readout row stops the tile stream for about ``60 + flen_out / 16`` cycles at its layer's end.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* bw_host keeps one completion record in flight per context with four more queued; a fifth queued completion of one context would be lost.
* No window that wraps past the top of the 48-bit address space is detected.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags.
