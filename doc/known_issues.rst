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
   * - Read-port utilization, ``top_targets.test_port_utilization``
     - The target is 85% of aggregation cycles and the best figure is 35.9% (``make test``), after a second attempt that widened the edge stream to four edges per transfer, folded up to four INT8 terms per element in bw_agg and banked the input buffer 16 ways. The first build measured 21.0%. The remaining limits are the row streams of bw_edge and bw_gather, which take one distinct row per cycle while the target graph needs about 2.2 terms per row at 3.3 terms per cycle, the gather beats, which take rows of one transfer up to the first bank conflict (2.05 terms per cycle on resident rows in ``unit_gather.test_read_rate``), and the 256 outstanding feature beats of bw_gather, which carry about 1.46 beats per cycle over a 175-cycle round trip. The same measure reads 20.0% at flen_in 16 (``top_targets.test_port_utilization_flen_16``). At flen_in 500 it reads 61.2% (``make bench-top_long``, test ``test_port_utilization_flen_500``).
   * - Fairness, ``top_targets.test_fairness_share``
     - The target is 5% of each weight share over 40,000 cycles, counted in edges on the dispatch handshake of bw_cmd. The worst measured error is 8.8%, for a weight-1 context, and every wait stays within the bound of the specification. The charge of a work unit is its estimate, corrected by the measured cycles only at the context's next turn, and with ``WU_CAP`` 64 a weight-1 context gets few enough work units that one unit's correction is several percent of its share. ``unit_cmd.test_fairness``, which retires work units at their estimates, measures 1.2%.
   * - ``comb_chain.test_chain_reuse``
     - Three chained intervals of one layer must load each of the two matrices once, and the bench counts 362 weight reads against 209. The results are exact. Since the two sides of bw_comb plan and load on their own, the intervals of one layer alternate between the sides and the first matrix is loaded a second time. Waiting for a load of the same matrix in progress on the other side was tried and did not change the count. The cause has not been found.
   * - ``unit_edge.test_sparse_rate``
     - bw_edge should stream the 4,096 terms of a sparse work unit (1,024 columns of degree 4 over 2^20 rows) at four per cycle after a fixed start. It takes 13,438 cycles from the first edge to the marker against a limit of 1,126, because windows are still formed one at a time at four to five cycles each. The sort by source row that would make the cost follow the edge count is not built.
   * - ``unit_cmd.test_read_reservation``
     - The bench requires that an unlimited context never waits more than 2,000 cycles between work units beside a read-limited one, and it waits 8,067. A read-limited turn whose next work unit cannot be reserved while its interval is open waits for its bucket to refill and holds the other contexts, because only a work unit can close an interval. The wait grew when the aggregation estimate went back to one cycle per term, which makes each turn hold more work units.
   * - Clock of 425 MHz at the slow corner (``make synth``)
     - The worst setup slack is -351 ps at 2,353 ps, so the logic as synthesized closes at about 370 MHz, and 13,939 endpoints fail (table below). The figure is the synthesis tool's timing before layout, with ideal clocks, on the design before the faster aggregation path, BF16 combination, chained layers and the read reservation were merged. The merged design has not been synthesized. This was the first attempt at the clock.
   * - CI within half an hour (``.ci/run``)
     - Missed. On a clean clone with an empty HOME on this 8-core machine, ``.ci/run`` took 1,539 s for ``make -j4 lint test elab`` alone, then about 10 minutes for the proofs beside CI coverage, which took about 24 minutes when it reused a built model of the whole block and is longer from scratch (``agg`` alone 1,083 s with line coverage under Verilator), and the mutants took about 15 minutes with four at a time. The run stays within the two-hour limit of CI. Moving more top-level benches out of ``make test`` would shorten it, but each of them covers a requirement target or corner case.

Failing paths at 425 MHz
------------------------

``make synth`` on the build with the RAMs on macros gives these groups of failing paths. Slacks are at the slow corner before layout, and each group names the worst path from its start register to its end register. No timing exception is set beyond the untimed reset, and the clock is not relaxed.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 35 35

   * - Unit
     - Slack (ps)
     - Endpoints
     - Path
     - Proposed fix
   * - bw_cmd
     - -351
     - 224
     - ``u_sched.turn_reg`` to ``u_sched.deficit_reg``: the deficit of the context in turn is read through an 8-way multiplexer, added to the credit, less the charge, saturated and written back by index.
     - Hold the deficit of the context in turn in a working register loaded when the turn starts, do the arithmetic on it, and write it back when the turn ends.
   * - bw_cmd
     - -139
     - 64
     - ``u_plan.act_reg`` to ``u_plan.fetch_end_reg``: the active entry selects the operands of the end-address sum in the same cycle.
     - Register the selected operands one cycle ahead of the sum.
   * - bw_edge
     - -238
     - 793
     - ``u_scan.u_heads.head_reg`` to ``u_scan.u_heads.group_min_reg``: the minimum over all heads is one comparator tree.
     - Split the tree in two stages, with the group minima registered between them.
   * - bw_edge
     - -209 to -251
     - 2,061
     - ``u_rowidx_ram`` read row select (``read_row_reg``) to ``u_scan.seen_reg`` and the row FIFO pointers: the read data of the tiled macros is selected and compared for deduplication in one cycle.
     - Register the row index read from the macros before the deduplication compare.
   * - bw_agg
     - -217
     - 2,543
     - ``g_float[].u_float.stage_b_leading_reg`` to ``sum_reg``: the normalizing shift and the rounding of the FP32 adder share its last stage.
     - Move the normalizing shift into the second stage with a leading-zero anticipator, so the last stage only rounds.
   * - bw_agg
     - -173
     - 3,858
     - ``float_mode_reg`` to every INT8 lane ``sum_reg``: one register selects the mode of 256 lanes.
     - Give each core its own copy of the mode register.
   * - bw_post
     - -189
     - 125
     - ``u_readout.pick_recip_reg`` and ``pick_quarter_reg`` to the partial products of ``g_mean[]`` (``hh_reg`` to ``ll_reg``): the quarter row is selected and multiplied 16 by 16 in one cycle.
     - Register the selected quarter row, and split each product over two stages.
   * - bw_post
     - -136
     - 498
     - ``u_readout.write_addr_reg`` to ``write_data_reg``: the address compare of the read-modify-write bypass selects a whole readout row.
     - Register the compare result one cycle early, from the merge address of the stage before.
   * - bw_comb
     - -182
     - 121
     - ``u_input.g_lane[].u_lane.shift7_reg`` to ``rounded_reg``: the last shift and the rounding add of the input scaling.
     - Split the shift and the rounding add into two stages.
   * - bw_comb
     - -121 to -151
     - 251
     - ``u_input.g_lane[].u_lane`` multiplier stages (``mult4_reg``, ``scale_outer_reg``, ``scale_middle_reg``) to ``scale_high_reg`` and ``scaled_reg``: partial-product sums of the scaling multiply.
     - Add one stage to the scaling multiply.
   * - bw_comb
     - -135
     - 138
     - ``u_input.u_recip.quot_reg`` to the lane products ``mean_hh_reg`` and ``mean_lh_reg``: the reciprocal reaches every lane unregistered.
     - Changed: both reciprocals are registered in ``bw_comb_input``, one copy per group of eight lanes, and the row data waits one cycle longer in the delay RAM. Checked by reasoning on logic depth only (the path now starts at a register beside the lanes). The full-size figure is not re-measured yet.
   * - bw_rob
     - -178
     - 668
     - ``u_rob0.id_rr_reg`` to ``slot_drop_reg``, ``slot_valid_reg``, ``slot_ctx_reg`` and ``id_wr_ptr_reg``: the round-robin pick over 32 IDs decodes into the slot updates in the same cycle.
     - Compute the next pick one cycle ahead and register it.
   * - bw_rob
     - -124
     - 70
     - ``u_marb.u_port0.wq_rd_ptr_reg`` and ``u_marb.rd_held_reg`` to ``u_rob0`` and ``u_rob1`` slot state: the request path crosses from the arbiter into the slot allocation unregistered.
     - Register the request at the input of bw_rob.
   * - bw_gather
     - -64
     - 2
     - ``r1_info_reg`` to ``r2_start_reg``: the row times the row length, plus the feature base, in one cycle.
     - Compute the product one stage earlier.
   * - bw_mpu
     - -37
     - 47
     - ``u_edge.queue_fetch_reg`` to the window lanes ``g_rd[].u_lane``: the edge unit's request reaches the window compare without a register.
     - Register the request at the output of bw_edge or the input of bw_mpu.
   * - bw_host
     - -15
     - 2
     - ``u_cq.g_ctx[].index_reg`` to ``g_ctx[].fault_addr_reg``: the completion index selects the fault address.
     - Register the selected index.

bw_marb and bw_pipe have no failing endpoint.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - State
   * - Split mode of the BF16 array
     - Not built. BF16 intervals run joined on the BF16 array under one side of ``bw_comb``, and never beside another interval. INT8 intervals of two contexts split the INT8 array.
   * - Sort by source row in bw_edge
     - Not built, so a sparse work unit costs four to five cycles per window (see ``unit_edge.test_sparse_rate``).
   * - Overlap of a work unit's column pass with the previous work unit in bw_edge
     - Not built. On the dense case of ``unit_edge.test_window_rate`` the column passes take 2,063 of 9,916 cycles.
   * - More than one distinct row per cycle on the row streams of bw_edge and bw_gather
     - Not built (first limit of the utilization target above).
   * - Gather beats of several destinations, or of edges from two transfers
     - Not built, so short runs and bank conflicts leave INT8 lanes idle.
   * - INT8 rows over 256 elements at 512 elements per cycle
     - Not built. Longer INT8 rows take one 256-element chunk per cycle.
   * - Layout of the whole block
     - ``make pnr`` is not set up and fails with a message that says so.

Weaknesses
----------

* ``make synth`` counts 632,755 flip-flops in the block before the merge, 180,785 of them in bw_agg and 277,677 in bw_comb. In bw_agg, 98,304 are the row arrays ``u_acc`` (16 copies of 8 by 512 bits) and ``u_partial`` (16 copies of 4 by 512 bits), which stay in flip-flops because each is under the 4,096-bit threshold of the RAM wrapper and as register-file macros they would take about 70,400 um2 against about 28,700 um2 of flip-flops. The fold added about 99,000 more flip-flops (a count of register declarations, not a synthesis report). In bw_comb, 131,072 are the accumulators and results of the processing elements.
* The INT8 fold of bw_agg, the four-lane pick of bw_edge, the gather edge stage, the BF16 path of bw_comb and the regions of bw_post have not been synthesized, so their timing at 425 MHz is unmeasured.
* bw_comb keeps the BF16 cluster array, 32 BF16 input lanes and 16-bit activation banks beside the INT8 path instead of sharing it.
* A chained interval waits for the hidden-row report without a time limit, and only a kill of its owner ends the wait. While it waits with the other half also held, no new interval can be aggregated.
* bw_pipe relies on bw_post to write every granule of ``pad16(hidden)`` of each hidden row. A granule that is never written shows the half's earlier contents.
* The mutant table has no rows on the logic added since the draw (the INT8 fold, the gather banks, the four-edge transfer, BF16 combination, chained layers, output regions and read reservation), because no second draw has been made.
* The aggregation estimate is one cycle per term and 256 bytes of row, which is four times the rate of resident 128-byte INT8 rows, so fewer work units are in flight than the engine could take when rows hit.
* The in-flight limit counts charge, which is an estimate, so an engine slower than its estimate puts more real engine time ahead of a newcomer than the limit.
* Held ring, plan and weight reads of throttled contexts occupy lane entries in bw_marb. Four of them on one lane and port stop that lane for every context until the buckets refill.
* Weight reads of a read-limited context wait for its bucket. Each side of bw_comb has its own weight loader, but the two share one read lane in bw_marb, so the held reads of a throttled context can still delay the other side's weights (found by reasoning, not measured).
* The write rate is kept only between work units. Writes are never held, so a work unit's writes may take the write level far below zero.
* A token bucket's level survives an abort and reopen. Reopened with the same write bucket of 1 beat per 16 cycles, a context aborted while throttled did not complete a 40-vertex layer within 40,000 cycles, and it completed in 1,052 cycles when reopened without the throttle.
* In bw_post, a context in write debt whose output-buffer region is full holds its own tile stream, and the later intervals of its aggregation-buffer half, until its bucket refills. A group of more than 512 buffer beats waits for both regions to empty, and in split mode it can wait until the other context's interval ends.
* bw_comb keeps an input stage and a tile output per side, so their lanes, dividers, activation banks and sum FIFOs are there twice. Their area has not been measured.
* A change between joined and split mode waits for 128 cycles without an issue. The mode follows which side has a tile ready, so a side that often waits for its input slot or its stream can make the array change mode often.
* The array mode of bw_comb is decided in the cycle of a tile's first issue: the grant depends on both sides' states, the room of both tile outputs and the order of their intervals, and it enables the activation and weight reads in the same cycle. This path has not been synthesized, and it may need the grant registered one cycle ahead (found by reasoning).
* A tile starts only with room for 32 rows in its side's tile output. Back-to-back INT8 tiles of ``flen_in`` from 66 to about 100 therefore wait for the previous tile's rows to leave, which costs rate that no test measures.
* bw_agg runs sparse work units near one term per cycle (0.97 in ``agg.test_gcn_rate``), because every run of about one term reads its partial row and writes it back, and bw_pipe takes one partial read and one row write per cycle.
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler covers kills, layer ends and read reservation only to depth 10. The unbounded proof ties them off, because it did not finish with them in 27 minutes, and retire corrections are in neither. The window proof of bw_mpu is bounded at depth 8.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order, and one context's slow writes on a port delay the acknowledgements of the others.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* The interface specification does not say whether a BF16 readout SUM starts from +0 or from the first row. The model starts from the first row, so a readout of rows that are all -0 gives -0.
* The victim tests of ``top_isolation`` give the shared run 3.0 times the solo time. A slower victim is reported as above 3.0 times, not measured.
* ``top_targets.test_fairness_share`` takes the charge bound ``C`` of the wait bound at ``WU_CAP`` times four cycles. The specification does not say whether ``C`` includes the retire correction.
* The fairness test reads bw_cmd's dispatch handshake, the one internal signal that a top-level test reads.
* Verilator reports a combinational loop (UNOPTFLAT) through ``release_now`` in ``bw_comb_input``, because its second bit reads the first. It only slows the model.
* The timing of ``make synth`` is taken before layout. Hold is not timed there, so the minimum input and output delays of ``syn/bw_gnn.sdc`` are not yet checked, and the reset is untimed until a buffer tree is built.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags.
* Several unit files exceed the 600-line guide (bw_edge_scan, bw_cmd_plan, bw_post, bw_comb).
