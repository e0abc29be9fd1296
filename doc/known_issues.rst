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
     - The target is 85% of aggregation cycles and the figure is 37.3% (``make bench-top_targets`` on the merged design), after a second attempt that widened the edge stream to four edges per transfer, folded up to four INT8 terms per element in bw_agg and banked the input buffer 16 ways (35.9%), and the later change to four rows per row transfer and eight row-lookup banks in bw_gather. The first build measured 21.0%. Pair beats do not change it, because the target graph's sources fit one window and its runs are whole columns of about nine terms. The remaining limits are the rows that miss in bw_gather, which leave at about one per cycle as one read request each (``unit_gather.test_row_rate``), the gather beats, which take rows of one transfer up to the first bank conflict (2.04 terms per cycle on resident rows in ``unit_gather.test_read_rate``), and the 256 outstanding feature beats of bw_gather, which carry about 1.46 beats per cycle over a 175-cycle round trip. The same measure reads 22.9% at flen_in 16 (``top_targets.test_port_utilization_flen_16``) and 61.2% at flen_in 500 (``make bench-top_long``, test ``test_port_utilization_flen_500``, not run again this round).
   * - ``top_split.test_victim_two_aggressors``
     - The victim (6,623 cycles alone, weight 4) is not done after 3.0 times its solo time next to a 1,024 to 1,024 aggressor and an aggressor write-throttled to 1 beat per 16 cycles, each of weight 2. A trace of the dispatches and half states shows why. Before the victim's first work unit is planned, the wide aggressor opens half 0 with three work units of 32 vertices, each charged 16,384 cycles of combination, and the throttled aggressor opens half 1 with three work units of 64 vertices and 1,024-byte output rows. In each case two units were loaded while no other context was eligible, and the third closed the held interval. Neither half was free again within the 19,869 cycles the test waits, because one interval needs about 49,000 cycles of combination and the other about 49,000 cycles of writes at its rate. Each aggressor holds one half only, so the rule that keeps a write-limited context to one half (design review, case S2) does not change this run, and the test fails the same way with it. By reasoning, one work unit of either aggressor holds a half for longer than the 7,900 cycles the victim can wait, so no dispatch rule that keeps work units whole meets the limit in this test.
   * - ``unit_edge.test_sparse_rate``
     - bw_edge should stream the 4,096 terms of a sparse work unit (1,024 columns of degree 4 over 2^20 rows) at four per cycle after a fixed start. It takes 13,438 cycles from the first edge to the marker against a limit of 1,126, because windows are still formed one at a time at four to five cycles each. The sort by source row that would make the cost follow the edge count is not built. No design can meet this limit under the interface specification: at ``H`` = 128 the work unit has 2,758 windows, and a transfer on either stream never holds two windows, so the stream needs at least 2,758 cycles. The row stream now carries up to four rows per transfer and is no longer a bound.
   * - ``unit_cmd.test_read_reservation``
     - The bench requires that an unlimited context never waits more than 2,000 cycles between work units beside a read-limited one, and it waits 8,066. A probe of the scheduler's state during that wait found no read-limited turn waiting for its bucket: the keep threshold of this layer equals the depth, so every load of the limited context closes its interval. The unlimited context's work units are charged about 4,090 cycles each (``WU_CAP`` 4,096 at one cycle per term), so each of its turns ends after one unit and closes its interval, and its next unit needs a free aggregation-buffer half. Both halves are held by intervals that sit behind its own earlier units in the bench's engine, so the wait is the engine time of those units. The limit dates from the estimate of four terms per cycle and cannot be met at these settings by the scheduling the specification sets. The test was left as it is.
   * - Clock of 425 MHz at the slow corner (``make synth``)
     - Missed after two attempts. The first attempt, on the design before the faster aggregation path was merged, gave a worst setup slack of -351 ps at 2,353 ps (about 370 MHz, 13,939 failing endpoints), the best figure so far. The second attempt fixed the paths of that run in the RTL (table below, "Changed" rows) and synthesized the merged design with split mode, where the worst slack is -815.2 ps (about 316 MHz) and 92,482 endpoints fail. The worst path is new: the sampled-sort rank of bw_edge (``u_scan.u_sort.index_reg`` to the write address of every tiled macro of ``u_sorted_ram``). Because that path misses by more than 15% of the period, the synthesis tool stops sizing for the clock and the other figures of that run are pessimistic (see the tools guide). The second run did not yet hold the last changes to bw_marb, the bw_post readout, the binary32 multiplier and the gather product. Both figures are the synthesis tool's timing before layout, with ideal clocks.
   * - ``top_ports.test_class_order_full_queue``
     - Passed on the build it was written on and fails on the merged design, whose bw_marb registers its configuration and kill inputs, releases held reads from a full lane and accepts write bursts from a registered grant. In ``make test`` on a clean clone it reported two releases, the first at cycle 98,184, where edge reads (class 0) that the test takes as pending appeared only in the fourth run after the release: runs of classes [1, 2], then [2], then [1, 1, 1, 1, 2], then [0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2]. The interface specification now lets up to four requests already chosen leave first in any class order, which covers the first two runs but not the third. Whether the edge reads were pending when that batch formed, or the batch left them out, was not traced.
   * - ``top_ports.test_aging_reads_before_writes``
     - Passed after the release fix of bw_pipe and fails on the merged design with the bw_marb changes named in the row above. In ``make test`` on a clean clone a write was taken at cycle 128,648, 19 cycles after a release with ``AGING`` at 8, in the same cycle as a read and among reads taken at cycles 128,631, 128,648, 128,665 and 128,682, so the check that aged reads go before writes failed. Whether that write was already chosen before the release (the specification allows one burst behind AW) or the order rule was broken was not traced.
   * - ``top_ports.test_class_order_after_stall``
     - Port 0 is stalled on AR and AW for 300 cycles fourteen times with ``AGING`` at 65,535. In ``make bench-top_ports`` only 2 of the 14 releases carried two classes or more among their first six requests, and the test needs three, so the order itself found no step down too many. An earlier build failed on the release at cycle 8,057 (classes 2, 1, 3, 1, 1, 1). A probe of bw_marb in that build showed a legal order: the first weight read had been chosen before the stall and waited in bw_rob's input register and AR slice, which the test did not count as offered, and the rest left as the old batch (one feat_in read and a write) and then the new batch in class order. The interface specification now states the requests already chosen between the queue and the port. The ports do not show which requests were pending (see the weaknesses below), and ``test_class_order_full_queue`` now checks the rule on releases that carry three read classes.
   * - ``top_ports.test_throttled_reads_beside_unlimited``
     - Context 1, unlimited, runs one INT8 layer of 96 vertices of degree 8, 500 to 128, in 8,124 cycles alone. Context 2, limited to 1 read beat per 16 cycles with depth 128, is given a layer of 2,000 vertices, 500 to 128, and context 1 posts the same shape of layer again 324 cycles later, when context 2 has issued its first weight read. Both contexts have weight 2. Context 1 then took 22,684 cycles, 2.79 times its solo time, against 2.2 times (17,873 cycles). The test was written for case S3 of the design review, held descriptor and weight reads of the limited context in the lanes of bw_marb. After the fix of S3 in bw_marb it takes exactly the same 22,684 cycles (2.91 times a solo time measured at 7,792 cycles in that run), so the slowdown has another cause, which was not traced. By reasoning, the limited context's weight load of 500 to 128 (1,000 beats) takes about 16,000 cycles at its rate, and if its interval holds the combination array in joined mode while the load trickles in, the other context waits for the array.
   * - CI within half an hour (``.ci/run``)
     - Missed. On a clean clone with an empty HOME on this 8-core machine, ``.ci/run`` took 2,994 s: 1,433 s for ``make -j6 lint test elab`` with the proofs beside it, then 1,558 s for coverage with the mutants beside it. The top-level benches on the simulator are most of the first step, and each of them covers a requirement target or corner case.

Failing paths at 425 MHz
------------------------

The first attempt of ``make synth`` on the build with the RAMs on macros gave these groups of failing paths, and each row says what was changed for the second. Slacks are at the slow corner before layout, and each group names the worst path from its start register to its end register. No timing exception is set beyond the untimed reset, and the clock is not relaxed.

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
     - Fixed in the RTL, not yet measured at full size. The deficit of the context in turn is held in a working register from the turn start and written back, saturated, after the turn ends. The credit to add and the charge of the turn's queue head are registered, so a context loads at most every second cycle. Synthesized alone (bw_cmd as top, same script and port delays), the path measured -130 ps before and the working register's worst path +124 ps after.
   * - bw_cmd
     - -139
     - 64
     - ``u_plan.act_reg`` to ``u_plan.fetch_end_reg``: the active entry selects the operands of the end-address sum in the same cycle.
     - Fixed in the RTL, not yet measured at full size. The colptr start and vertex count are registered and the end is summed in the next cycle. The products of the layer set-up now also take registered operands. Synthesized alone, the path had +120 ps before and the new sum has +374 ps after.
   * - bw_edge
     - -238
     - 793
     - ``u_scan.u_heads.head_reg`` to ``u_scan.u_heads.group_min_reg``: the minimum over all heads is one comparator tree.
     - Changed: the minimum is taken in three registered steps (groups of 4 heads, groups of 32, all 1,024), and a window opens from the registered result. The full-size figure is not re-measured yet. A synthesis of bw_edge_heads alone with the unit constraints of the layout flow, which is not a make target, still misses the clock on the second step (-139.5 ps between registers), so this row stays open. A version that took the second and third steps from all pairwise comparisons of their inputs met the clock there (+248.2 ps), but in a synthesis of bw_edge alone it moved the worst path to the rowidx RAM through the lane choice into the release queue and head registers (-475.1 ps, against better than -162 ps without it), so it was not kept.
   * - bw_edge
     - -209 to -251
     - 2,061
     - ``u_rowidx_ram`` read row select (``read_row_reg``) to ``u_scan.seen_reg`` and the row FIFO pointers: the read data of the tiled macros is selected and compared for deduplication in one cycle.
     - Changed: the rows of the lanes taken in a cycle are registered in ``u_scan.u_dedup``, which looks up the bitmap in the next cycle and writes the row queues from an output register. The full-size figure is not re-measured yet.
   * - bw_agg
     - -217
     - 2,543
     - ``g_float[].u_float.stage_b_leading_reg`` to ``sum_reg``: the normalizing shift and the rounding of the FP32 adder share its last stage.
     - Changed, full-size figure not re-measured yet. The second stage anticipates the leading one from the operands beside the subtraction. The last stage rounds only sums and differences that cancel at most one bit, after a shift of at most one place, and sends a larger cancellation, which is exact, through the long shift without rounding. In a synthesis of bw_agg alone at the slow corner with the top's port budgets, run by hand outside the make targets, this path went from -128 to -43 ps and the second stage from -104 to -10 ps, so both still miss there.
   * - bw_agg
     - -173
     - 3,858
     - ``float_mode_reg`` to every INT8 lane ``sum_reg``: one register selects the mode of 256 lanes.
     - Changed, full-size figure not re-measured yet. The INT8 and BF16 lanes each have their own running-value select, and the select reaches the cores one-hot, so the mode register reaches only the written words and the row write. No copy per core was made, because synthesis merges equal registers. In the synthesis of bw_agg alone this path went from -22 to +708 ps, but the select now reaches the first stage of the BF16 adder at -209 ps (see the weaknesses).
   * - bw_post
     - -189
     - 125
     - ``u_readout.pick_recip_reg`` and ``pick_quarter_reg`` to the partial products of ``g_mean[]`` (``hh_reg`` to ``ll_reg``): the quarter row is selected and multiplied 16 by 16 in one cycle.
     - Changed, full-size figure not re-measured yet. The selected quarter row and both reciprocals are registered before the 16 by 16 products, which adds a sixth cycle to the emit path (``EM_LAT`` in bw_post). The products were not split further, and no synthesis of the readout was run after the change.
   * - bw_post
     - -136
     - 498
     - ``u_readout.write_addr_reg`` to ``write_data_reg``: the address compare of the read-modify-write bypass selects a whole readout row.
     - Changed: the compare is made one cycle early from the address of the next fold, and each of the 64 values has its own registered copy of the three selects. In a synthesis of bw_post_readout alone the selects reach ``write_data_reg`` with +10 ps, against -157 ps from ``write_valid_reg`` before. The paths from the row RAM and from ``merge_data_reg`` through the saturating add still fail there (-216 ps and -141 ps). The full-size slack has not been measured again since.
   * - bw_comb
     - -182
     - 121
     - ``u_input.g_lane[].u_lane.shift7_reg`` to ``rounded_reg``: the last shift and the rounding add of the input scaling.
     - Changed: the lane shifts twice the scaled value by ``agg_shift`` and rounds with a 10-bit add in the last stage, so no add is wider than 34 bits, within the nine-cycle latency. In a synthesis of 32 lanes alone this stage had -94 ps before and all lane paths have at least +173 ps after. The full-size slack has not been measured again since.
   * - bw_comb
     - -121 to -151
     - 251
     - ``u_input.g_lane[].u_lane`` multiplier stages (``mult4_reg``, ``scale_outer_reg``, ``scale_middle_reg``) to ``scale_high_reg`` and ``scaled_reg``: partial-product sums of the scaling multiply.
     - Changed: both multiplies of the lane are split into 16 x 8 partial products, joined in the next stage, and the idle stage of the old lane took the extra step, so the latency stays nine cycles. In a synthesis of 32 lanes alone the sums had -118 ps and the products -67 ps before, and all lane paths have at least +173 ps after. The full-size slack has not been measured again since.
   * - bw_comb
     - -135
     - 138
     - ``u_input.u_recip.quot_reg`` to the lane products ``mean_hh_reg`` and ``mean_lh_reg``: the reciprocal reaches every lane unregistered.
     - Changed: both reciprocals are registered in ``bw_comb_input``, one copy per group of eight lanes, and the row data waits one cycle longer in the delay RAM. Each INT8 lane also splits its products into eight 16 x 8 parts, and each BF16 lane registers ``fp32(1/n)`` before its multiplier. Checked by reasoning on logic depth only (the path now starts at a register beside the lanes). The full-size figure is not re-measured yet.
   * - bw_rob
     - -178
     - 668
     - ``u_rob0.id_rr_reg`` to ``slot_drop_reg``, ``slot_valid_reg``, ``slot_ctx_reg`` and ``id_wr_ptr_reg``: the round-robin pick over 32 IDs decodes into the slot updates in the same cycle.
     - Changed: the next read ID is picked one cycle ahead by a rotated search and registered. In a synthesis of bw_rob alone the pick has +572 ps and the slot updates +495 ps, against -225 ps from ``id_rr_reg`` before. The full-size slack has not been measured again since.
   * - bw_rob
     - -124
     - 70
     - ``u_marb.u_port0.wq_rd_ptr_reg`` and ``u_marb.rd_held_reg`` to ``u_rob0`` and ``u_rob1`` slot state: the request path crosses from the arbiter into the slot allocation unregistered.
     - Changed: bw_rob holds each read for one cycle in an input register before it allocates a slot, and ``s_ar_ready`` comes from registers only. The rate tests of ``unit_rob`` still carry 1.000 beats or reads per cycle. The full-size slack has not been measured again since.
   * - bw_gather
     - -64
     - 2
     - ``r1_info_reg`` to ``r2_start_reg``: the row times the row length, plus the feature base, in one cycle.
     - Changed, full-size figure not re-measured yet. The first row register forms only the product, from a row length in bytes that is registered with the row, and the second adds ``x_in``. The beat count comes from the low six bits, beside the product. In a synthesis of bw_gather alone, run by hand with port delays of 5% of the period, the path went from -320 to -132 ps, so it still misses there. The top's port budgets could not be used, because with them the unit's own port paths miss by about 500 ps and synthesis then relaxes every path. The product has since been split into two halves, the upper and lower 12 bits of the row times the row length, which the second stage adds to ``x_in``. That change was checked by the unit bench only, with no synthesis run.
   * - bw_mpu
     - -37
     - 47
     - ``u_edge.queue_fetch_reg`` to the window lanes ``g_rd[].u_lane``: the edge unit's request reaches the window compare without a register.
     - Changed: each bw_mpu lane holds a request for one cycle in an input register before the window check, at one request per cycle. In a synthesis of bw_mpu alone the check from that register has +57 ps. The full-size slack has not been measured again since.
   * - bw_host
     - -15
     - 2
     - ``u_cq.g_ctx[].index_reg`` to ``g_ctx[].fault_addr_reg``: the completion index selects the fault address.
     - Changed: the record address for a fault is registered per context, with the sum of the two bases registered a cycle before, so the slot index only meets one add. In a synthesis of bw_host alone that path has +260 ps, against +40 ps before. The full-size slack has not been measured again since.

bw_marb and bw_pipe have no failing endpoint.

The second attempt (``make synth`` on the merged design with split mode) gives these worst paths per unit. Each row names the start and end register of the unit's worst endpoint.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 70

   * - Unit
     - Slack (ps)
     - Endpoints
     - Worst path
   * - bw_edge
     - -815.2
     - 40,530
     - ``u_scan.u_sort.index_reg`` to the write address of the macros of ``u_sorted_ram``. The rank write address reaches every tiled macro unregistered. Changed: the rank is taken in three registered steps (the slot, eight group counts, and the write address and data), so the RAM is written from flops. In a synthesis of bw_edge_sort alone with the unit constraints of the layout flow, the path measured -303 ps before, and after the change the worst path between registers has +183 ps (group counts) and the RAM pins +1,023 ps. In a synthesis of bw_edge alone in the same way, the worst path into the sorted RAM went from -324.4 ps (the rank write address) to -32.9 ps (its read address, from the lane choice). The full-size figure is not re-measured yet.
   * - bw_comb
     - -537.6
     - 27,431
     - ``u_farray`` cluster ``done_select_reg`` to ``u_adder.stage_a_lesser_reg``: the cluster's operand select into the first stage of the shared binary32 adder, which this round's change to that adder lengthened.
   * - bw_post
     - -534.7
     - 7,611
     - ``u_readout.pick_quarter_reg`` to ``g_mean[].hh_reg``. Changed after this run: the selected quarter row is registered before the products.
   * - bw_gather
     - -493.9
     - 10,374
     - ``r2_slot_reg`` to ``fill_valid_reg``: the slot of the row stage decoded into the fill valid bits. Changed after this run: the row lookup is split into eight banks by slot. The valid and half bits of a slot are read one register earlier and kept up to date, each bank picks its free fill entry a cycle ahead, the pin check compares the tag's window with both window counts instead of subtracting, and a forwarded tag is compared a cycle early. In a synthesis of bw_gather alone run by hand, timing register-to-register paths only, the worst path into ``fill_valid_reg`` went from -171 to +55 ps and into ``slot_valid_reg`` from -151 to +373 ps, and no path from the row lookup into the fill table or the fetch jobs fails. What still fails there by up to 44 ps runs from the tag RAM through the decision into the load of the decision register and from the response queues into the read credits. The full-size figure is not re-measured yet.
   * - bw_mpu
     - -462.4
     - 48
     - ``u_edge.queue_fetch_reg`` to the input register of a read lane: the edge request still crosses into bw_mpu through the lane select before its register. Changed after this run: the fields of a lane's input register load whenever it can take a request, so ``s_rd_valid`` reaches only its valid bit. In a synthesis of bw_mpu alone with the port budgets of ``pnr/unit.sdc``, the path from ``s_rd_valid`` of the edge lane into that register went from +913 ps to +1,299 ps, and the offset bits reach it with +1,294 ps. The rest of the path lies in bw_edge. The full-size slack has not been measured again.
   * - bw_agg
     - -415.6
     - 5,506
     - ``s2_select_reg`` to ``g_float[].u_float.stage_a_lesser_reg``: the running-value select into the first adder stage.
   * - bw_rob
     - -372.4
     - 204
     - ``u_cmd.u_sched.resv_valid_reg`` to ``free_count_reg`` (port 0, -332 ps) and similar paths from the reservation into the slot count. Changed after this run: the free count moves only with the allocation from the input register and the last beat, and the input register's fields load whenever it can take a read, so ``s_ar_valid`` reaches only the input register's valid bit and the idle flags. In a synthesis of bw_rob alone with the port budgets of ``pnr/unit.sdc``, ``s_ar_valid`` had +434 ps into ``free_count_reg`` before and now reaches no register with less than +1,054 ps. That run's own worst path (-37 ps, +30.5 ps before) starts at the reset input, which the unit constraints give 40% of the period, and reaches the ID pick through the ready of the AR slice. The unit layout meets it. The full-size slack has not been measured again.
   * - bw_marb
     - -352.6
     - 183
     - ``tick_count_reg`` to ``rd_avail_reg``: the refill, the level and the reserved beats summed in one cycle. Changed after this run: the read hold is registered, the configuration and kill inputs are registered at the unit edge, and the free beats are formed from the registered level and reserved beats. The full-size figure is not re-measured yet.
   * - bw_cmd
     - -324.1
     - 581
     - ``u_sched.resv_ctx_reg`` to ``u_sched.refund_left_reg``: the read-bucket test of every context, the dispatch decision, the sum of reserved beats in flight and the refund's context select in one cycle. Changed after this run: the reserved-beat sum takes each load from its report register a cycle later, so the refund no longer waits for the dispatch decision, the charge in flight is summed with and without the load and then selected, and the bucket test compares with and without the last reservation before it selects. In a synthesis of bw_cmd alone (the first step of ``make pnr UNIT=bw_cmd``), the worst path from a register into ``refund_left_reg`` went from +447 ps to +778 ps, into the reserved-beat sums from +37 ps to +131 ps, and from the report registers into the dispatch register of ``bw_cmd`` from +299 ps to +274 ps. The path from the input port ``s_retire_ctx`` into ``refund_left_reg`` still fails in that run (-218 ps before, -209 ps after), because the unit constraints give the port 40% of the period. The full-size figure is not re-measured yet.
   * - bw_host
     - -147.3
     - 10
     - ``u_cq.rr_reg`` to ``u_cq.send_offset_reg``. Changed after this run: the round-robin start is a mask register and the pick is one-hot, with the record fields taken through an AND-OR mux. In a synthesis of bw_host alone the path from the round-robin state to ``send_offset_reg`` went from +727 ps to +982 ps. That run has its own worst paths (-170 ps) from the fault code inputs, which carry the 40% input budget of the unit constraints there. The full-size slack has not been measured again.
   * - bw_pipe
     - -140.3
     - 4
     - ``u_comb`` side 1 ``u_input.read_ptr_reg`` to ``cr1_granule_reg``: the second row-read lane enters bw_pipe unregistered. Changed after this run: the row reads of both lanes are registered at the bw_pipe input before the granule product, which adds one cycle to every row read. In a synthesis of bw_pipe alone at the slow corner with the unit port budgets, run by hand outside the make targets, this path went from -253 ps (lane 0) and -217 ps (lane 1) to no failing endpoint. The full-size figure is not re-measured yet.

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
     - Not built. On the dense case of ``unit_edge.test_window_rate`` the column passes take 2,063 of 8,893 cycles.
   * - Gather beats of four destinations, or of edges from two transfers
     - Not built. A beat holds at most two destination runs (a pair beat), only for INT8 rows whose padded length is 16, 32, 64 or 128 elements and destinations that differ in the lowest bit, and only edges of one transfer, so short runs and bank conflicts still leave INT8 lanes idle.
   * - INT8 rows over 256 elements at 512 elements per cycle
     - Not built. Longer INT8 rows take one 256-element chunk per cycle.
   * - Layout of the whole block
     - ``make pnr`` lays out four units alone, and the rest are not laid out (see Layout below).

Weaknesses
----------

* ``make synth`` counts 632,755 flip-flops in the block before the merge, 180,785 of them in bw_agg and 277,677 in bw_comb. In bw_agg, 98,304 are the row arrays ``u_acc`` (16 copies of 8 by 512 bits) and ``u_partial`` (16 copies of 4 by 512 bits), which stay in flip-flops because each is under the 4,096-bit threshold of the RAM wrapper and as register-file macros they would take about 70,400 um2 against about 28,700 um2 of flip-flops. The fold added about 99,000 more flip-flops (a count of register declarations, not a synthesis report). In bw_comb, 131,072 are the accumulators and results of the processing elements.
* The INT8 fold of bw_agg, the four-lane pick of bw_edge, the gather edge stage, the BF16 path of bw_comb and the regions of bw_post have not been synthesized, so their timing at 425 MHz is unmeasured.
* A synthesis of bw_agg alone at the slow corner with the top's port budgets, run by hand outside the make targets on the final RTL of the changes to the failing paths above, misses the clock on three groups: the running-value select (``s2_select_reg``) into the compare, exponent difference and alignment of the first BF16 adder stage at -209 ps on 286 endpoints, which met before the lanes got their own selects, fold 1 to fold 2 of the INT8 fold (``u_fold.term_reg`` to ``pair_reg``) at -83 ps on 284 endpoints, which was -96 ps before the changes, and the two BF16 adder stages given in the table above. The worst slack of these runs moved by up to 40 ps between runs of similar RTL, and synthesis's own estimate of the miss (152 ps before the changes, 22 ps after) does not agree with its path report. A synthesis of bw_gather alone showed several thousand failing endpoints that the full-size run did not report, at slacks that changed from run to run, so unit runs of bw_gather are not a guide for that unit.
* bw_comb keeps the BF16 cluster array, 32 BF16 input lanes and 16-bit activation banks beside the INT8 path instead of sharing it.
* A chained interval waits for the hidden-row report without a time limit, and only a kill of its owner ends the wait. While it waits with the other half also held, no new interval can be aggregated.
* bw_pipe relies on bw_post to write every granule of ``pad16(hidden)`` of each hidden row. A granule that is never written shows the half's earlier contents.
* The mutant table has no rows on the logic added since the draw (the INT8 fold, the gather banks, the four-edge transfer, BF16 combination, chained layers, output regions and read reservation), because no second draw has been made.
* The aggregation estimate is one cycle per term and 256 bytes of row, which is four times the rate of resident 128-byte INT8 rows, so fewer work units are in flight than the engine could take when rows hit.
* The in-flight limit counts charge, which is an estimate, so an engine slower than its estimate puts more real engine time ahead of a newcomer than the limit.
* When the entries of a ring, plan or weight lane of bw_marb at a port all hold held reads, a read of another context that reaches the lane releases one of them, so it is taken and issues within 100 cycles. A held read at the head of the lane's requester is not released, so reads of other contexts queued behind it in the same requester wait until its bucket refills. Each release also puts the held context further into debt than the read bound of the specification allows without it.
* Weight reads of a read-limited context wait for its bucket. Each side of bw_comb has its own weight loader, but the two share one read lane in bw_marb. A read of the other side that reaches the lane now releases a held read, but one that sits behind a held read in the shared requester still waits (found by reasoning, not measured).
* The write rate is kept only between work units. Writes are never held, so a work unit's writes may take the write level far below zero.
* The binary32 multiplier ``bw_comb_fmul`` failed in a synthesis of 32 BF16 lanes alone, its 24 x 12 products by -125 ps and its rounding stage by -49 ps. It now forms eight 12 x 6 products, and the exponent range checks for the three normalization steps are made in the sum stage, with the latency unchanged at three cycles. A synthesis of one ``bw_comb_flane`` alone at the slow corner, run by hand with the top's port budgets, went from -66.5 ps (the products) to +71.8 ps (the sum stage now the worst), and the lane area grew from 305 to 349 square microns. The 32-lane run was not repeated, and the full-size figure is not re-measured yet.
* Synthesis of one unit alone gives slacks that move by 100 ps or more between runs of nearly the same design, because the synthesis spreads its effort over the whole unit. The figures in the table above are from single runs.
* The pipeline model of bw_rob in ``model/`` has the input register and the ID picked a cycle ahead, but ``make model`` runs it with OKAY responses only, because with error responses it took 586 s. That run, made once by hand, found no error, so error beats in the pipeline are checked by a run outside the make target.
* In bw_post, a context in write debt whose output-buffer region is full holds its own tile stream, and the later intervals of its aggregation-buffer half, until its bucket refills. A group of more than 512 buffer beats waits for both regions to empty, and in split mode it can wait until the other context's interval ends.
* bw_comb keeps an input stage and a tile output per side, so their lanes, dividers, activation banks and sum FIFOs are there twice. Their area has not been measured.
* A change between joined and split mode waits for 128 cycles without an issue. The mode follows which side has a tile ready, so a side that often waits for its input slot or its stream can make the array change mode often. ``top_aggpath.test_mode_change_cost`` measured 43.7 cycles per vertex for INT8 500 to 128 beside seven short intervals of another context, one per 800 cycles, against 31.25 at the specification's rate, about 340 cycles per short interval (design review, case S5). The interface specification gives no limit, so the figure is only reported.
* The array mode of bw_comb is decided in the cycle of a tile's first issue: the grant depends on both sides' states, the room of both tile outputs and the order of their intervals, and it enables the activation and weight reads in the same cycle. This path has not been synthesized, and it may need the grant registered one cycle ahead (found by reasoning).
* A tile starts only with room for 32 rows in its side's tile output. Back-to-back INT8 tiles of ``flen_in`` from 66 to about 100 therefore wait for the previous tile's rows to leave, which costs rate that no test measures.
* bw_agg runs sparse work units at 2.31 terms per cycle in ``agg.test_gcn_rate`` and runs of one term at two terms per cycle in ``agg.test_short_runs_rate``, because a beat holds at most two destination runs and bw_pipe takes one partial read and one row write, each of at most two rows, per cycle. Pair beats leave the port-utilization figure at 35.7% (``make bench-top_targets``, the same 9,517 read beats over 13,315 aggregation cycles as before), because the 2,048 sources of the target graph fit one window, so its runs are whole columns of about nine terms.
* Pair beats have not been synthesized in bw_agg and bw_gather, and two of their paths may not meet 425 MHz (found by reasoning). ``s_feat_ready`` of bw_agg now depends on the partial-row request, which compares both destinations with the writes of every stage and queue slot, and it reaches the output stage of bw_gather in the same cycle. The edge stage of bw_gather picks the second run after the first run's lanes are known. The eight partial rows per core also add 32,768 flip-flops to bw_agg, counted from the declarations.
* In the hand synthesis of bw_pipe alone (unit port budgets, outside the make targets), the pair steering of the bank write ports grew the unit from 283,710 to 423,632 cells and from 323,197 to 339,361 um2. Thirteen endpoints still fail there, all granule products of accesses accepted from a port (partial read at -265 ps, row write at -161 ps, hidden write). The same products met in the full-size run, whose ports arrive earlier than the unit budget, so they were left as they are. Before the change the ``ctx_kill`` input also reached the bank write data at -215 ps on 4,632 endpoints, which the state-based steering removed.
* The pair-beat change to bw_gather, bw_agg and bw_pipe has not had an independent design review.
* ``rtl/bw_agg.v`` holds about 1,080 lines, above the split guideline of about 600 lines of logic. Only the head-item decode was moved out (``bw_agg_decode``).
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler covers kills, layer ends, read reservation and retire corrections only to depth 10. The unbounded proof ties them off, because it did not finish with the first three free in 27 minutes, nor with retire corrections free in 30 minutes. With corrections the harness asserts the bound per round, not the number of rounds. The window proof of bw_mpu is bounded at depth 8.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* bw_gather takes rows that miss at about one per cycle (0.97 to 1.17 in ``unit_gather.test_row_rate``), because its fetch jobs leave as one read request per cycle and each of its eight banks queues only four jobs. Rows that hit reach 3.84 rows per cycle when scattered, because rows of one bank wait for the next cycle, and rows of the next transfer join only within the same window, so windows of one or two rows stay at one transfer per cycle.
* bw_gather takes fetch jobs from its eight bank queues in turn rather than in the order of the rows, so a row of a later window can be fetched ahead of an earlier one by up to the depth of the queues. ``unit_gather.test_throughput`` reports 0.29 terms per cycle (14,319 cycles) at rows of 500 bytes, where a single queue in row order with one row per transfer gave 0.30 (13,627 cycles). Which of the two changes costs the difference was not measured.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order, and one context's slow writes on a port delay the acknowledgements of the others.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* The interface specification does not say whether a BF16 readout SUM starts from +0 or from the first row. The model starts from the first row, so a readout of rows that are all -0 gives -0.
* The victim tests of ``top_isolation`` give the shared run 3.0 times the solo time. A slower victim is reported as above 3.0 times, not measured.
* ``top_targets.test_fairness_share`` measured 4.3% worst share error in ``.ci/run`` on the merged design of this round, against 1.2% on the branch of the scheduler change alone. It still meets 5%, with less margin, and the cause of the change was not traced.
* ``top_targets.test_fairness_share`` takes the charge bound ``C`` of the wait bound at ``WU_CAP`` times four cycles, which covers a unit charged up to four times its estimate at retire.
* The scheduler charges a retire correction only for a unit that took at least twice its aggregation estimate. A context whose units take between one and two times their estimate can therefore use up to twice its weight share of aggregation time, while its share of dispatched terms stays its weight share.
* A read-limited turn whose next work unit cannot be reserved while its interval is open waits for the refill and holds the other contexts, because only a work unit can close an interval. It needs descriptor, colptr or weight reads of the same context to take the free beats after the previous load. The unit bench does not model those reads, and no test provokes the wait.
* The fairness test reads bw_cmd's dispatch handshake, the one internal signal that a top-level test reads.
* Verilator reports a combinational loop (UNOPTFLAT) through ``release_now`` in ``bw_comb_input``, because its second bit reads the first. It only slows the model.
* The timing of ``make synth`` is taken before layout. Hold is not timed there, so the minimum input and output delays of ``syn/bw_gnn.sdc`` are not yet checked, and the reset is untimed until a buffer tree is built.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags. With two tags no read ever waits in the input register, so ``make model`` does not reach the rules the input register adds. With three tags the model ran past 456 s and was stopped, and only copies with those rules broken on purpose were run, each failing within five cycles.
* The overlap checks of ``top_split`` read the tile handshake of bw_comb, an internal interface. The stimuli post the second context once the first has tile beats. In ``test_split_abort_waiting_interval`` the aborted context had no tile beat at the abort, but the test does not check where its interval was, so whether it waited in bw_comb behind the other context was not observed at the top level. ``comb_unit.test_kill_behind`` covers that case in the unit.
* ``top_split.test_split_int8_bf16`` and ``test_split_gin_beside_gcn_bf16`` report the overlap of their intervals without requiring it, because the interface specification does not say whether BF16 splits.
* The fault tests of ``top_split`` fault a context in the layer after the one that was combined beside the other context. A fault inside the same layer would need a third aggregation-buffer half while both halves are in combination.
* The tile trace of the top-level benches keeps an interval of a killed context open, so the beats of the same context and half after a reopen join that interval. The split checks count only intervals that started before the kill.
* Several unit files exceed the 600-line guide (bw_edge_scan, bw_cmd_plan, bw_post, bw_comb).
* The order of requests at a port is stated in the interface specification ("Order of requests at a port"), but the pending requests are not visible at the ports. ``top_ports.test_class_order_after_stall`` checks it only after long stalls, where the first six requests past those offered may step down in class at most once, and it passed with the class order reversed in the testbench. ``top_ports.test_class_order_full_queue`` releases a stalled port one request at a time and takes a read class as pending at a release when it was read at least twice in the 400 cycles before the stall and in the pulses after it. Its contexts are laid out so that edges arrive on port 1 while port 0 is stalled. A requester whose next reads depend on data from port 0 can still have nothing queued after a long stall, so a failure of this check can come from the stimulus. To check the batch rule exactly, the specification would need to state which requests a requester queues while its port is stalled, or a register would need to show the pending requests per class.
* The interface specification does not say whether a batch has "nothing left to issue" once its last request has been issued inside the port but not yet offered on AR. ``top_ports.test_class_order_full_queue`` sets one such read aside behind the one offered in a stall, because a port takes two cycles from request to AR. The runs seen at the ports fit a design that forms the next batch at that point, in the stall, from the few requests then pending (for example the offered read, one read issued behind it, a batch of six, then a batch of twelve that arrived in the stall). The failing release of ``top_ports.test_class_order_after_stall`` fits the same explanation, by reasoning only.
* A release can pass the order check with the class order reversed when it shows only the rest of the batch in progress and one more batch, so ``top_ports.test_class_order_full_queue`` relies on several releases with three read classes pending. Write requests are left out of that check, because the specification does not say whether a read held on AR stops a write from being offered on AW.
* The interface specification does not say whether the rotation over banks continues from one batch to the next. The bank check of ``top_ports.test_class_order_full_queue`` therefore leaves out the first two runs after a release, and two batches of one class that join into one run could still give a false failure.
* The interface specification gives no order among aged reads and no bound at the ports on the wait of an aged request, because the age of a request is not visible there. Aged reads go before aged writes, so while a port is held often and its reads keep ageing, a write has no bound on its wait (by reasoning). ``top_ports.test_aging_reads_before_writes`` checks only that reads go first.
* ``top_ports.test_aging_reads_before_writes`` takes reads at the pulse before a write and at the two after it as proof that aged reads were pending. A read that arrives less than ``AGING`` cycles before a pulse is not aged, and a write may then go first. With the default port mask, where row reads wait for edges read through the stalled port, the check flagged two writes taken with reads around them, which this can explain. The test therefore keeps edges on the other port.
* The interface specification does not say where a descriptor, colptr or weight read of a read-limited context waits while fewer than eight beats are free, nor whether such a read may delay the reads of other contexts from the same requester (design review, case S3). The specification bounds no context's layer time beside another, so ``top_ports.test_throttled_reads_beside_unlimited`` uses the 2.2 times solo of the requirements. With one layer of 96 vertices it fails at 2.79 times (listed above). Earlier versions of the test with two layers measured 2.07 times for 96 vertices and 1.83 times for 160 vertices, because the weight loads are then a smaller part of the time. Nothing at the ports shows whether the limited context's held reads filled the weight lane, so the cause is taken from the design review and was not traced.
* The specification gives no figure for how close a backlogged context must come to its read or write rate, so ``top_ports`` reports the achieved rates without a limit.
* Writes of a write-limited context are never held, and the specification gives no bound on write beats in a span of ``T`` cycles. ``top_ports.test_write_bucket`` checks a bound derived from the dispatch rule (depth plus rate times ``T`` / 16 plus the rows of the in-flight limit, of both aggregation-buffer halves and of one output-buffer region), which an unthrottled context would exceed only over long spans.
* The specification says that a new ``PORT_MASK`` applies from the next cycle, but not whether a request accepted before the write and issued after it takes the old or the new port. ``top_ports.test_port_and_bank_remap`` accepts either for two cycles after the write's response and the new one after that.
* A synthesis of bw_edge alone at 425 MHz with the port delays of the top level, which is not a make target, still fails on the rank write address of the sampled sort (``u_scan.u_sort.index_reg`` to the sorted RAM) and on paths from ``ctx_kill`` and ``cfg_win_base``. Those two ports carry the top level's input delay there, while in the block they come straight from registers of bw_host, so only the full-size run can tell whether these paths fail.
* A write-limited context no longer takes the second aggregation-buffer half (design review, case S2), but it keeps its one half until combination has taken every row, which waits for its writes. An interval of 1,024 rows of 512 bytes at 1 beat per 16 cycles holds that half for about 112,000 cycles (by reasoning), and during that time every other context shares the remaining half.
* Held weight and ring reads of a read-limited context that fill the entries of their lane in bw_marb are now released one at a time for a read of another context that reaches the lane (design review, case S3). ``unit_marb.test_held_lane_other_context`` covers the ring lane in the unit bench. No top-level test runs two weight loaders or several rings against a throttled context. ``top_ports.test_throttled_reads_beside_unlimited`` runs the case at the top level; it failed at 2.79 times the unlimited context's solo time before this change (listed above).
* In split mode a side has one weight half, so a matrix of two passes is reloaded for every group of 32 vertices and the load does not overlap compute (design review, case S6). ``top_aggpath.test_split_two_pass_matrix`` measured 211 cycles per vertex for INT8 300 to 600 over 64 vertices, about half of them beside another context, against 87.9 at the specification's 2,048 MACs per cycle. The interface specification gives no limit for a split side, so the figure is only reported.
* bw_comb holds 714,148 flip-flops after this round (``make synth``), and only about 164,000 of them are accounted for on its unit page. The rest has not been broken down, so the flip-flop budget of bw_comb is open.
* The tests of ``top_aggpath`` aim at transfers that carry terms of several destinations, at four rows per transfer between bw_edge and bw_gather and at the sort by source row, but those are internal and the tests check only the outputs, the port rules and the write trace. Whether a run actually reached those cases was not observed.
* ``top_aggpath.test_short_runs_windows`` sizes its layers from the window height of the bw_edge and bw_gather pages (2,048 rows at flen_in 16, 1,024 at flen_in 100), because the interface specification does not define windows. The short-run sweeps of ``top_aggpath`` use 192 INT8 and 64 BF16 vertices per layer, fewer rows than one window, so there the sources spread over one window only.
* ``top_aggpath.test_sparse_hub_two_contexts`` uses 8,192 vertices. The context's 64 MB region would hold about 1.8 million vertices at flen 16 (about 36 bytes per vertex over the four windows), but every vertex costs half a cycle of combination at flen 16, so the size is set by simulation time.
* ``make bench-top_aggpath`` took 639 s of wall time on the shared 8-core machine with one other simulation beside it (59 s to 125 s per test), and 1,007 s in an earlier run with more load. CI aims at ten minutes for the whole of ``make test``, and this bench alone takes most of that.

Layout
------

``make pnr`` lays out bw_mpu, bw_rob, bw_host and bw_marb, each alone with the constraints of ``pnr/unit.sdc`` (see the layout guide, ``doc/layout.rst``). The rows below are its misses and the checks it leaves out.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check or unit
     - Reason
   * - bw_marb setup margin at WC (``make pnr UNIT=bw_marb``)
     - The layout passes every rule with 41.3 ps of setup slack at WC (287.4 ps at BC). The first attempt missed by -947.7 ps. For the second, the configuration and kill inputs were registered at the unit edge, the free beats were formed from the registered level and reserved beats, the choice was started from per-entry kill, hold and age flags, and write bursts were accepted from a registered grant. An intermediate layout with only the first two changes missed by -38.3 ps, on ``s_wr_ready`` from ``s_wr_addr`` and on ``m_ar0_addr`` and ``m_ar1_addr`` from ``kill_reg``, and a layout of the RTL just before the last, equivalent change to the age counters met by only 0.1 ps. The worst path runs from the entry flags through the choice to ``m_ar0_addr`` and ``m_ar1_addr``, which have no register and get 60% of the period under the unit constraints, so a small change to the choice can miss again. Registering the port requests would cost a cycle between the choice and ``bw_rob``.
   * - bw_rob router DRC (``make pnr UNIT=bw_rob``)
     - The latest layout has no router DRC violation. The layout before it left 301 violations (metal, corner and end-of-line spacing on M4) along the pin edge of one ``fakeregfile_128x64`` macro, and four placements of the macros by hand left 306 to 472. The cause was not found, so the violations may return with another placement or netlist.
   * - bw_cmd, bw_edge, bw_gather, bw_agg, bw_pipe, bw_comb and bw_post
     - Not laid out. Unit synthesis (the first step of ``make pnr UNIT=name``) gives 113,614, 392,101, 316,996, 1,402,083, 279,545, 2,909,739 and 387,553 cells, so every one is past the 40,000 cells up to which a block is taken whole and must be laid out at reduced sizes. No reduced-size parameter set was made for them in the time, and bw_cmd (16 register file macros) was not tried whole either. Their timing after layout, their routed equivalence and their reset from unknown values are unchecked.
   * - Whole block and top-level test of the synthesized netlist
     - Not done. The block is not laid out at any size, and no top-level test runs on a synthesized netlist.
   * - Hold repair on the unit ports
     - ``pnr/unit.sdc`` puts the chip-port budgets of ``syn/bw_gnn.sdc`` on the unit ports. With the 5% minimum input delay, every input bit that lands on a register misses hold by the clock tree latency, and the flow adds thousands of hold buffers (13,552 in the repair of ``pnr/cts_hold.tcl`` on bw_rob, after 5,549 in the flow's own). Between units on one clock tree both ends see the same latency, so these buffers are mostly not needed in the block.
   * - Hold at the BC corner through XOR and XNOR cells
     - The router warns in every unit's figures that the fast-corner libraries lack some arcs of the XOR and XNOR cells and passes those arcs by, so hold paths through them are not timed at BC.
   * - Register file timing at BC
     - ``fakeregfile_128x64`` has a single Liberty file, which is read at both corners, so its own timing does not change with the corner.
   * - Routed-net check
     - ``pnr/signoff.tcl`` counts nets with no wire at all. A net that is wired but open is left to the router's own report, which ``pnr/check.py`` reads as the DRC count.
   * - Equivalence proof strength
     - The proof runs in replace mode with registers free (not paired one to one), the golden design powering up in whatever state serves and coarse cells, as the checker's verdict line states. The reference is written by the synthesis tool from its own reading of the RTL, not by an independent reader.
   * - Netlist reset check
     - It runs on the synthesized netlist, not the routed one, with every input held low rather than unknown. Control outputs are picked by name and by the lists of ``dv/netlist/netlist.mk``, and data outputs may stay unknown.
   * - Layout sign-off beyond the router
     - No DRC or LVS deck is run on the GDS. The asap7 platform has no sign-off deck beyond the flow's own checks.
