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
   * - ``top_features.test_gin_chain_bf16``
     - Chained layers are not built, as for ``test_gin_chain``. The write trace shows the hidden rows written to memory at the first descriptor's ``x_out``.
     - Chained layers (``mlp_next``) are not built. The pair is validated and the ring head passes both entries, but the second layer does not run, so the pair runs as one plain layer and its outputs are wrong. A hidden-row path from bw_post into the aggregation buffer is needed. The chained descriptor now travels in ``BW_WUI_DESC2`` of every work unit of the pair.
   * - ``top_features.test_bf16_gcn``, ``top_features.test_bf16_max_specials``
     - BF16 layers are not connected through combination and post processing. The aggregation engine produces BF16 rows that match the model, and the BF16 reciprocal, multiplier, input lane, clustered array and post lane exist with unit tests of their own, but bw_comb and bw_post still run every layer through the INT8 path.
   * - ``top_features.test_readout_bf16``, ``top_features.test_sampled_bf16``, ``top_corners.test_flen_500_602_bf16``, ``top_corners.test_bf16_nan_inf_max``
     - BF16 layers run through the INT8 combination and post path, as above, so the output rows and the FP32 readout rows differ from the model.
   * - ``top_corners.test_mean_no_in_edges``
     - The BF16 context runs through the INT8 path, as above. The INT8 context of the same test matches the model.
   * - ``top_features.test_sampled_over_cap``
     - A sampled layer with 40 slots under ``WU_CAP`` 16 faults ``ROW_RANGE`` although every slot holds a row below ``nv`` or 0xFFFFFFFF. A vertex whose ``samples + 1`` terms exceed ``WU_CAP`` is cut into pieces that bw_edge does not handle (a sampled layer's work-unit cap of ``max(WU_CAP, samples + 1)`` is the planned fix).
   * - ``top_features.test_split_two_contexts``, ``top_features.test_split_join_switch``
     - Split mode is not built. The requirements ask for a splittable array and the microarchitecture has two contexts combined at once, although the interface specification does not show it at the ports. The tile beats of the two contexts follow each other and never interleave.
   * - ``top_features.test_random_feature_mix``
     - The mix contains BF16 layers and chains, which fail as above. The contexts that only fault or abort are checked too, and the test reports every context that differs. The four seeds of ``top_long.test_random_feature_mix_seeds`` (outside ``make test``) fail the same way, and in each of them the faulted and the aborted context match the model.
   * - ``top_targets.test_port_utilization``
     - The target is 85% of aggregation cycles and the measured figure is 21.0%. Rows are reused within an interval, so the layer needs only about 9,525 beats, and the gather unit passes at most one edge per cycle, so the ports idle while the lanes work. The second review estimates a ceiling near 78% with one INT8 element per lane per cycle.
   * - ``unit_edge.test_sparse_rate``
     - bw_edge should stream the 4,096 terms of a sparse work unit (1,024 columns of degree 4 over 2^20 rows) at four per cycle after a fixed start. It takes 13,438 cycles from the first edge to the marker against a limit of 1,126, because windows are still formed one at a time at four to five cycles each and this work unit has 2,758 windows. The sort of each work unit's edges by source row that would remove the per-window cost is not built.
   * - ``top_targets.test_fairness_share``
     - The target is 5% of each weight share over 40,000 cycles, counted in edges on the dispatch handshake of bw_cmd. The worst measured error is 7.4%, for a weight-1 context (0.0579 against 0.0625), and another weight-1 context is 5.8% off. At ``WU_CAP`` 64 a weight-1 context gets about 22 work units in the window, so one work unit is 4.4% of its share. The edges fetched at the ports give 7.5%.
   * - ``top_isolation.test_victim_wide_aggressor``
     - The victim (10,905 cycles alone) is not done after 3.0 times its solo time next to a 1,024 to 1,024 aggressor of one in-edge per vertex. Work units are still charged and limited by their aggregation estimate alone, so the aggressor's combination-bound intervals hold both aggregation-buffer halves.
   * - ``top_isolation.test_victim_read_throttled``
     - The aggressor at 8 beats per 16 cycles and depth 512 reads 4,106 beats above depth plus rate times ``T`` / 16 within one span of 4,549 cycles, which is the debt floor of 4,096 beats, and the victim is not done after 3.0 times its solo time. Reads are not yet reserved from the bucket at dispatch.
   * - ``top_isolation.test_victim_write_throttled``
     - The victim is not done after 3.0 times its solo time next to an aggressor writing at 1 beat per 16 cycles. The output buffer drains in arrival order, so the throttled rows hold every context's writes (DR-03).
     - The target is 5% of each weight share over 40,000 cycles and the worst measured error is 36.9%, for a weight-1 context (7.5% before the aggregation estimate moved to four terms per cycle). The aggregation engine of this branch still runs at about one term per cycle, so units bound by their aggregation estimate are charged about four times their estimate at retire while units bound by their combination estimate are not, and the units of this test sit on the border between the two. At ``WU_CAP`` 64 a weight-1 context also gets only about 22 work units in the window, so one work unit is 4.4% of its share. The unit bench's ``unit_cmd.test_fairness``, which counts dispatched edges directly, measures 1.2%.
   * - ``top_targets.test_victim_slowdown``
     - The target is 2.2 times the solo time and the measured ratio is 4.01 (6,738 cycles alone, 27,052 with the aggressor), against 2.02 before the estimate moved to four terms per cycle. The in-flight limit of 4,096 cycles of charge now admits four of the aggressor's hub pieces of 4,096 terms (1,024 cycles of estimate each) before the victim arrives, and the engine of this branch takes about 4,096 cycles for each, so about 16,000 cycles of aggressor work sit ahead of the victim. The test is expected to pass again once the aggregation engine runs at four terms per cycle; it was not run with that engine.
     - The target is 85% of aggregation cycles and the measured figure is 21.0% (9,525 beats over 22,701 cycles). In the top level ``bw_edge`` still sends one edge per transfer at about 1.5 cycles per term, which sets the pace. Measured alone, ``bw_agg`` applies 3.32 terms per cycle on a dense work unit (``agg.test_gcn_rate``) and ``bw_gather`` sends 2.05 terms per cycle from resident rows (``unit_gather.test_read_rate``), against about 3.3 that the layer needs. The row stream of one row per cycle bounds the layer near 2.3 terms per cycle, see the weaknesses below.

   * - Clock of 425 MHz at the slow corner (``make synth``)
     - The worst setup slack is -351 ps at 2,353 ps, so the logic as synthesized closes at about 370 MHz, and 13,939 endpoints fail. The figure is the synthesis tool's timing before layout, with ideal clocks and wire loads by fan-out. Its own estimate of the layout, which counts the buffers and sizing that placement adds, calls the clock met by 2 ps. The failing paths are listed below with the change proposed for each.

   * - CI within half an hour (``.ci/run``)
     - Not shown. Each step was run once on the shared 8-core host, under a load of 3 to 20 from other work: the model tests 14 s, ``make lint`` 150 s, ``make elab`` 11 s, ``make test`` 932 s at ``-j2`` (CI gives ``-j4``), ``make formal`` 565 s and the full ``make coverage`` 2,645 s. The mutants were not timed. The steps measured sum to over 70 minutes, so CI coverage now takes only ``top_random`` and ``top`` of the top-level benches. That coverage run took 630 s at a load of about 3 and gave the same figures per unit as the full one. With formal and coverage side by side, CI still needs about half an hour before the mutants.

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
     - Register the reciprocal once per lane group before the products.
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
   * - Chained layers (GIN MLP)
     - bw_post's side is built and unit-tested. The second pass in bw_comb and the hidden rows in bw_pipe are not connected, see above.
   * - BF16 combination
     - Built and unit-tested as separate modules, not yet connected in bw_comb, see above. BF16 post processing and readout are connected in bw_post.
   * - Split mode of the systolic array
     - Not built. The four modules always run joined, so two contexts never combine at once.
   * - Token reservation at dispatch
     - The second review's case 4 is open: a debt floor either stalls every tenant behind one unit or lets a context read above its rate (``top_isolation.test_victim_read_throttled``).
   * - Independent output-buffer regions
     - The output buffer drains groups in arrival order, so a context whose writes are throttled holds up the others (DR-03).
   * - Two INT8 elements per lane per cycle
     - The second review's case 6 is open.
   * - Token reservation at dispatch
     - The second review's case 4 is open: a debt floor either stalls every tenant behind one unit or lets a context read above its rate.
   * - Two INT8 elements per lane on long rows
     - INT8 rows of up to 256 elements take 512 elements per cycle through the fold. Longer INT8 rows still take one 256-element chunk per cycle.
   * - Beats of several destinations
     - A beat of ``bw_gather`` holds terms of one destination run only, so short runs leave INT8 lanes idle.
   * - Sampled hub pieces
     - A sampled layer whose ``samples + 1`` exceeds ``WU_CAP`` is cut into pieces that bw_edge does not handle.
   * - Layout of the whole block
     - ``make pnr`` is not set up and fails with a message that says so. ``make synth`` synthesizes and times the whole block, and it fails on the negative slack listed above.

Weaknesses
----------

* The interface specification does not say whether a BF16 readout SUM starts from +0 or from the first row. The model starts from the first row, so a readout of rows that are all -0 gives -0.
* bw_agg holds about 181,000 flip-flops, mostly the row accumulators.
* bw_comb keeps the BF16 cluster array, 32 BF16 input lanes and 16-bit activation banks beside the INT8 path instead of sharing it. The area has not been measured.
* A chained interval waits for the hidden-row report without a time limit, and only a kill of its owner ends the wait. While it waits with the other half also held, no new interval can be aggregated.
* bw_pipe relies on bw_post to write every granule of ``pad16(hidden)`` of each hidden row. A granule that is never written shows the half's earlier contents.
* No mutant rows cover the BF16 and chained-layer logic of bw_comb and bw_pipe, because no draw has been made since it was added.
* ``make synth`` counts 632,755 flip-flops in the block, 180,785 of them in bw_agg and 277,677 in bw_comb. In bw_agg, 98,304 are the row arrays ``u_acc`` (16 copies of 8 by 512 bits) and ``u_partial`` (16 copies of 4 by 512 bits), which the RAM wrapper keeps in flip-flops because none exceeds 4,096 bits. They take about 28,700 um² of flip-flops before their multiplexers. On the platform's 128 by 64 register files they would fit in 12 macros (3,300 um²) only if the 16 cores shared deeper arrays, which the one read and one write port of a macro rules out while every core reaches its rows each cycle. As 8-row and 4-row arrays they would need 256 macros (70,400 um²), more than the flip-flops. In bw_comb, 131,072 are the accumulators and results of the processing elements, which are not RAM.
* A Verilator model of the whole block took 22 minutes to build while the shared 8-core host ran at a load of about 18, and under 4 minutes at a load of about 3. CI coverage leaves out ``top_stress``, ``top_features`` and ``top_targets`` for that reason, and ``make coverage`` runs them.
* Verilator reports a combinational loop (UNOPTFLAT) through ``release_now`` in ``bw_comb_input``, because its second bit reads the first. It only slows the model. Two separate wires for the two bits would remove it.
* The scheduler's in-flight limit counts aggregation estimates only, so an aggressor whose work units are bound by combination is not limited, and the victim test passes with a margin of 8% (2.02 against 2.2).
* The scheduler's in-flight limit counts charge, which is an estimate, so an engine slower than its estimate puts more real engine time ahead of a newcomer than the limit (see ``top_targets.test_victim_slowdown`` above).
* A read-limited turn whose next work unit cannot be reserved while its interval is open waits for the refill and holds the other contexts, because only a work unit can close an interval. It happens only when the same context's descriptor, colptr or weight reads took the free beats after its previous load.
* Held ring, plan and weight reads of throttled contexts occupy lane entries in bw_marb. Four of them on one lane and port stop that lane for every context until the buckets refill.
* A read-limited context's own weight and colptr reads can take every refilled beat while its next work unit waits for its whole need, which slows only that context.
* Weight reads of a read-limited context wait for its bucket. bw_comb takes intervals in order, so while it waits for those weights the intervals of other contexts queue behind it and the array idles. This was found by reasoning and was not measured.
* No top-level test of the project runs a read-limited context, so the bound of a work unit's read beats (``RD_BEATS``) is checked against bw_edge and bw_gather only by one probe run outside the project: a context of rate 8 and depth 512 ran a 300-vertex INT8 layer (128 to 64) beside an unlimited context, both outputs matched the model, the arbiter's checker saw no edge or gather beat beyond the reservations, and the context read at most 704 beats in any 1,024 cycles (bound 1,024) and 1,897 in any 4,096 (bound 2,560).
* The write rate is kept only between work units: writes are never held, so a work unit's writes may take the write level far below zero.
* bw_agg holds about 280,000 flip-flops, the earlier 181,000 and about 99,000 that the fold added (a count of register declarations, not a synthesis report). Most of the rest are the row accumulators, partial-row words and the input queue.
* bw_gather forms a beat only from the edges of one transfer, so a transfer split by a bank conflict or a run boundary leaves the rest of its edges to a beat of their own. On resident rows of 128 bytes it sends 2.05 terms per cycle (``unit_gather.test_read_rate``, dense case), below the 3.3 terms per cycle that the port-utilization target needs.
* The row stage of bw_gather, like the row stream of bw_edge, takes one row per cycle. The target graph of the port-utilization test has about 1,770 distinct rows per work unit of 4,096 terms (an estimate for random sources), so the rows alone take about 8,000 cycles of the layer, against the 5,600 cycles that 85% needs.
* bw_agg runs sparse work units near one term per cycle (0.97 in ``agg.test_gcn_rate``), because every run of about one term reads its partial row and writes it back, and bw_pipe takes one partial read and one row write per cycle.
* The INT8 fold and the new aggregation lane have not been synthesized, so their timing at 425 MHz is unmeasured.
* With line coverage on, the Verilator build and run of the ``agg`` bench took 18 minutes with two build jobs on a loaded machine, past the earlier 900-second limit, so ``agg_TIMEOUT`` is now 2,400 seconds. The bench then covers 98.9% of the lines and 98.3% of the branches of bw_agg, and ``unit_gather`` covers 99.3% and 100% of bw_gather, each measured on its own bench. The whole ``make coverage`` target was not run.
* In the top level, bw_edge still sends one edge per transfer, on lane 0 of the gather unit's four-lane input, so every beat holds one term there.
* The scheduler's in-flight limit counts aggregation estimates only, so an aggressor whose work units are bound by combination is not limited, and the victim test passes with a margin of 14% (1.89 against 2.2).
* The column pass of bw_edge does not overlap the previous work unit, and bw_edge takes about 1.5 cycles per term.
* The column pass of bw_edge does not overlap the previous work unit. On the dense case of ``unit_edge.test_window_rate`` the column passes take 2,063 of 9,916 cycles.
* ``m_row_*`` carries one row per transfer and a window's edges follow its last row. On the requirements' port-utilization graph a work unit holds about 2.2 terms per distinct row, so the row stream limits bw_edge to about 2.2 terms per cycle there. In ``unit_edge.test_window_rate`` the 8,294 window rows take 8,294 of the layer's 9,916 cycles.
* The path that picks the four lanes of a bw_edge run, from the rowidx RAM output through the row compares, the self-edge placement and the dedup bitmap to the next read address, has not been timed.
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler covers kills, layer ends and read reservation only to depth 10; the unbounded proof ties them off because it did not finish with them in 27 minutes. The unbounded proof took 7 minutes under ``make formal`` (all proofs 7.5 minutes) but 23 minutes in another run on a busier machine, so its run time varies widely. Both leave out retire corrections: a positive correction returns charge the engine did not use, so a context may dispatch more than one turn's credit in a round and the bound holds in engine cycles, not in charge. It proves the bound in charge only, so a read-limited turn that waits for its refill is not covered in cycles. The window proof of bw_mpu is bounded at depth 8, for one lane and for the unit.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* Timing of the whole block at 425 MHz has not been measured. Units were synthesized alone while they were designed, which is no sign-off figure.
* In bw_post, a context in write debt whose output-buffer region is full holds the shared tile stream, and with it the other interval in split mode, until its bucket refills. A group of more than 512 buffer beats waits for both regions to drain and would deadlock behind an interleaved interval of the other half. Two intervals of one context must not be interleaved, or the readout fold order breaks. None of these cases has a test.
* bw_post starts no burst of a context in write debt, but bw_marb may still hold an offered burst below its debt floor when a completion record of the same context pushes the bucket down, and the writer then waits for the refill.
* A BF16 readout beat takes about 11 cycles per 32 elements in bw_post (estimated from its stages, not measured), and a readout row stops the tile stream for about ``60 + flen_out / 16`` cycles at its layer's end.
* The timing of ``make synth`` is taken before layout. Hold is not timed there, so the minimum input and output delays of ``syn/bw_gnn.sdc`` are not yet checked, and the reset is left untimed until a buffer tree is built for it.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* ``top_targets.test_fairness_share`` takes the charge bound ``C`` of the wait bound at ``WU_CAP`` times four cycles (256). With ``C`` at the estimate of its own work units (64 cycles) the bound for a weight-1 context is 1,920 cycles, and the longest wait measured is 4,101 cycles, because the engine takes about 1.6 times its estimate and the retire correction adds the rest. The specification does not say whether ``C`` includes that correction.
* The victim tests of ``top_isolation`` give the shared run 3.0 times the solo time. A slower victim is reported as above 3.0 times, not measured.
* ``top_isolation.test_back_to_back_slow_records`` sends the records to port 0 with ``PORT_MASK``. Every write burst uses ID 0, so the other context's writes on port 0 are acknowledged after the slow records in AXI order, and its run time is logged but not checked.
* A token bucket's debt survives an abort and reopen. Reopened with the same write bucket of 1 beat per 16 cycles, a context that was aborted while throttled did not complete a 40-vertex layer within 40,000 cycles, and it completed in 1,052 cycles when reopened without the throttle. ``top_isolation.test_abort_holding_output_buffer`` therefore reopens without it. The specification does not state a bucket's level after a kill or a reopen.
* When several completion records of one context are in flight, the record address ``CQ_BASE + 64 * (DONE_COUNT mod CQ_SIZE)`` is read with ``DONE_COUNT`` not yet counting the earlier records. The model places each record by its own completion number.
* If reads are reserved from the bucket at dispatch, a work unit at ``WU_CAP`` 4,096 and 500 INT8 features can need about 8 beats per term, far more than a depth of 512 beats, so it could never be dispatched unless units are also cut to the bucket depth.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags.
