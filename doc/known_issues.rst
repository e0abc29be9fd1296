Known issues
============

Every failing test, missed target, missing feature and known weakness of the design as it stands is listed here with its reason. A failing test stays in its bench and is named in that bench's ``_KNOWN_FAIL`` list, so ``make test``, or ``make test-long`` for the tests it runs, reports it without failing. A listed test that starts to pass fails the target until it is taken off the list.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test or target
     - Reason
   * - ``top_split.test_victim_two_aggressors``
     - The victim (6,623 cycles alone, weight 4) is not done after 3.0 times its solo time next to a 1,024 to 1,024 aggressor and an aggressor write-throttled to 1 beat per 16 cycles, each of weight 2. A trace of the dispatches and half states shows why. Before the victim's first work unit is planned, the wide aggressor opens half 0 with three work units of 32 vertices, each charged 16,384 cycles of combination, and the throttled aggressor opens half 1 with three work units of 64 vertices and 1,024-byte output rows. In each case two units were loaded while no other context was eligible, and the third closed the held interval. Neither half was free again within the 19,869 cycles the test waits, because one interval needs about 49,000 cycles of combination and the other about 49,000 cycles of writes at its rate. Each aggressor holds one half only, so the rule that keeps a write-limited context to one half (design review, case S2) does not change this run, and the test fails the same way with it. By reasoning, one work unit of either aggressor holds a half for longer than the 7,900 cycles the victim can wait, so no dispatch rule that keeps work units whole meets the limit in this test.
   * - ``top_release_d.test_reopened_limited_hub_pieces``
     - The hub layer of a reopened read-limited context (rate 8, depth 256, BF16 MAX, 100 to 16, ``WU_CAP`` 16) must finish within its solo time plus the refill of every work unit's need and of its unreserved reads (bw_cmd page, Completion bound of a read-limited layer). It takes 36,937 cycles against a bound of 34,258, 1.08 of the bound and 3.05 times solo (``make bench-top_release_d``). It took 37,214 cycles, 0.96 of the bound, while the read bound counted five beats per row of this layer. It now counts four (``P``), which lowered the needs and with them the bound, and the layer's time stayed the same. A probe of the same run counted 1,379 read beats of the context at the ports during the layer (472 of the graph window, 856 of rows, 51 of weights), against a refill of about 18,000 beats at its rate, so its bucket does not set its pace. What does has not been traced.
   * - ``unit_edge.test_sparse_rate``
     - bw_edge should stream the 4,096 terms of a sparse work unit (1,024 columns of degree 4 over 2^20 rows) at four per cycle after a fixed start. It takes 12,366 cycles (13,438 before the cheaper window openings) from the first edge to the marker against a limit of 1,126, because windows are still formed one at a time at four to five cycles each. The sort by source row that would make the cost follow the edge count is not built. No design can meet this limit under the interface specification: at ``H`` = 128 the work unit has 2,758 windows, and a transfer on either stream never holds two windows, so the stream needs at least 2,758 cycles. The row stream now carries up to four rows per transfer and is no longer a bound.
   * - ``unit_edge.test_sparse_port_rate``
     - On sparse work units bw_edge must send rows at least as fast as the ports take them, 2/S rows per cycle for rows of S beats per slot. At a window height of 128 it sends 0.312 rows per cycle against 0.0625. At a height of 2,048 it sends 0.656 against 1.0 (0.612 before the cheaper window openings), because the windowed scan costs one cycle per column run, three cycles per window and a column pass of about 1,027 cycles per work unit. By the bw_edge page, hiding the column pass and opening each window in one cycle would still give only 0.90, so the rate needs the sort by source row.
   * - ``unit_cmd.test_read_reservation``
     - The bench requires that an unlimited context never waits more than 2,000 cycles between work units beside a read-limited one, and it waits 7,842 (8,066 before read-limited contexts were kept to one half with rows). Each unit of the unlimited context is charged about 4,090 cycles against a credit of 1,024, so every turn of it ends after one unit, each unit is an interval of its own and needs a free aggregation-buffer half. With two halves and the bench's engine running each unit for its whole estimate in dispatch order, the gap is one to two units of engine time. The 2,000-cycle limit dates from the estimate of four terms per cycle and cannot be met at these settings by the scheduling the specification sets. The test was left as it is.
   * - bw_comb flip-flop budget and clock (``make synth UNIT=bw_comb``)
     - The budget is 400,000 flip-flops. With BF16 on the INT8 array the unit counts 510,225 and, after two timing fixes, 536,413 (719,054 before). The processing elements hold 210,926, the cluster adders and their operand registers 117,248, the two input stages 94,958, the skews and readout 58,950 and the sequencers 29,771 (the unit page gives the table). Moving the input-stage staging and the interval tables behind the RAM wrappers was not done. The unit misses 425 MHz by 275.8 ps, in the product stage and the last stage of the ``bw_agg_float`` adder of the clusters, after two attempts (-277.2 ps on the first run).
   * - Clock of 425 MHz at the slow corner (``make synth``)
     - Missed. The single synthesis of the whole block gave -351 ps at best (about 370 MHz) on the design before the faster aggregation path, -477.5 ps after the third attempt and -606.1 ps (about 338 MHz, 73,151 failing endpoints) on the merged design before the fixes below. ``make synth`` now synthesizes the block unit by unit and times the joined netlist. Two runs of it were made on the design as it stands: the first gave -503.9 ps (59,232 failing endpoints), and the second, after the read stage of bw_gather took its load enable off the pick, gave -503.9 ps (about 350 MHz, 54,768 failing endpoints), worst in bw_edge from the rowidx RAM's read register to ``u_scan.window_end_reg``. The table below gives the worst path of each unit in the second run. The slack of one path moves with the area of the netlist it is timed in (see below), so the figures of the unit steps and of the two pieces of the join are not those of the whole block.
   * - ``top_isolation_c.test_victim_dense_hit_aggressor`` (``make test-long``)
     - A victim of half the weight beside a dense aggressor whose rows hit must finish within 2.2 times its solo time. It took 1.61 times before the row pass of bw_edge and takes 2.43 times on the merged design (2.39 on the row-pass design alone, while the scheduler's read-limited changes alone give a pass), so the row pass or the keep rule of bw_gather slows it. The cause has not been traced. The requirement's own victim test (``top_targets.test_victim_slowdown``, power-law aggressor) passes at 1.84 times.
   * - ``top_isolation_d.test_reopen_full_read_bucket``
     - A reopened read-limited context with a full bucket of 512 beats must read at least three quarters of it in its first 2,000 cycles. It reads 331 beats on the merged design and on the design with the scheduler's read-limited changes alone (a read-limited context kept to one half with rows, hub intervals before the last not counted, the hold of an open hub interval), while the row-pass design alone passes. The cause has not been traced.
   * - ``top_graph_read_kill.test_abort_graph_read_held``
     - A defect of the test, not of the design. Its first round reaches the case it is written for: AR is held on both ports with graph reads of context 5 offered, context 5 is aborted, quiesces within its limit (548 cycles against 2,039), and the bystanders' bytes and records match. In the second round the victim is context 2, which was a bystander in the first, and the test's expected write spans still place the bystanders' completion records in queue slot 0, so the byte check reports 64 bytes at slot 1 and 64 missing at slot 0 for contexts 0 and 1 (``make bench-top_graph_read_kill``). ``test_aborts_in_random_traffic`` of the same bench passes.
   * - ``top_isolation_c.test_victim_single_term_runs`` (``make test-long``)
     - A victim of half the weight is not done within 3.0 times its solo time of 5,299 cycles on the merged design (``make bench-top_isolation_c``) beside an INT8 aggressor of ``flen_in`` 100 whose runs are all one term long. On the scheduler change alone it took 2.77 times (6,160 cycles alone, 17,068 shared), the same to the cycle as the scheduler before the half count, which does not apply to this layer. Those units run at their estimate, so the aggressor may owe its limit plus two charges, about 12,280 cycles, ahead of the victim, and the limit of 2.2 is missed by the owed-time limit as specified.

Failing paths at 425 MHz
------------------------

The last complete ``make synth`` (slow corner, 2,353 ps, RAMs on macros, before layout with ideal clocks) gives these worst paths per unit. A path between registers of one unit is timed in that unit's own synthesis, and a path to or from a port of a unit in the joined netlist. No timing exception is set beyond the untimed reset, and the clock is not relaxed. ``make synth UNIT=name`` synthesizes one unit alone with the port budgets stated in ``syn/unit.sdc`` and ``doc/layout.rst``.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 70

   * - Unit
     - Slack (ps)
     - Endpoints
     - Worst path
   * - bw_edge
     - -503.9
     - 49,479
     - ``u_rowidx_ram`` read register to ``u_scan.window_end_reg``, within the unit. Its worst path between units is ``u_rob0.r1_ctx_reg`` into the response queue of bw_edge (-346.1 ps).
   * - bw_marb
     - -296.2
     - 171
     - ``u_cmd.u_sched.resv_beats_reg`` to ``u_port1.live_reg``, across the boundary from bw_cmd, register to register. Within the unit the worst is -89.4 ps.
   * - bw_comb
     - -238.1
     - 2,476
     - A BF16 cluster's adder, ``stage_b_magnitude_reg`` to ``sum_reg``, within the unit This was the separate BF16 array. On the shared array that replaced it, ``make synth UNIT=bw_comb`` gives -275.8 ps in the product and last stages of the shared binary32 adder (``bw_agg_float``), not yet timed in ``make synth``.
   * - bw_mpu
     - -224.4
     - 183
     - ``g_wr[1].u_lane.in_reg`` to ``skid_reg``, timed in the joined piece. The same path measures -1.3 ps in the synthesis of the unit alone, whose area is 2,196 um2 against 1.02 million um2 for the piece. After this run the window select got a register stage of its own (bw_mpu page), not synthesized since.
   * - bw_rob
     - -221.5
     - 1,154
     - The block input ``m_axi0_wready`` (40% of the period outside) into ``u_w_skid.main_data_reg``.
   * - bw_cmd
     - -216.0
     - 237
     - ``fault_pend_reg`` to ``fault_addr_reg``, -114.7 ps in the synthesis of the unit alone. After this run the pick and the address add were put in consecutive cycles (bw_cmd page), not synthesized since.
   * - bw_gather
     - -207.7
     - 317
     - ``u_read.head_reg`` through the pick to ``u_read.entry_staged_reg``, the staged marks of the rows read ahead. The bank reads now start from the read stage's registers, but the pick itself, from the entry ring's head through the twelve positions, still misses: -204.0 ps into the read stage's valid bit and -183.0 ps into its read bits, against -212.1 ps into the bank read enables before the read stage. Outside the read path, the row stage's ``fill_base_reg`` misses by 37.2 ps, and the response queue heads into ``slot_filling_reg`` and ``fill_valid_reg`` missed by 227.7 ps in the run before and pass in this one.
   * - bw_post
     - -170.0
     - 344
     - The MEAN readout scaling, ``u_readout.g_mean[13].outer_reg`` to ``product_reg`` (65-bit sum), with the 16 x 17 products before it. The intake path from the control queue to ``p1_bytes_reg`` (-459.8 ps before) and the ring space count (-121.4 ps alone before) pass. The INT8 lanes went from -202.9 ps (two 16 x 16 products) to -54.8 ps (the sum of four 8 x 16 products), and the intake's new vertex partial products miss by 50.9 ps. Splitting the MEAN products by bytes did not help in a synthesis of the unit alone (-214.1 ps), because the selected quarter row reaches them through a fan-out tree of about 1 ns.
   * - bw_agg
     - -161.7
     - 407
     - A core's ``select_reg`` to an INT8 lane ``sum_reg``, within the unit.
   * - bw_host
     - +159.8
     - 0
     - ``u_cq`` ``index_reg`` to ``err_addr_reg``.
   * - bw_pipe
     - +169.9
     - 0
     - ``row_granules_reg`` to ``pw1_granule_reg``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - State
   * - Sort by source row in bw_edge
     - Not built, so a sparse work unit costs four to five cycles per window (see ``unit_edge.test_sparse_rate``).
   * - Overlap of a work unit's column pass with the previous work unit in bw_edge
     - Not built. A work unit whose rows fit one window (``nv`` at most the window height) now skips the column pass and is streamed in a single pass at four terms per cycle. For the windowed scan the overlap is planned on the bw_edge page, with the rule that a slot held in the column pass is freed at once on a kill (design review, case E3).
   * - Gather beats of four destinations
     - Not built. A beat holds at most two destination runs (a pair beat), whose second run may now go on into the next beat, and takes edges from several transfers of one window. Short runs and bank conflicts still leave INT8 lanes idle.
   * - INT8 rows over 256 elements at 512 elements per cycle
     - Not built. Longer INT8 rows take one 256-element chunk per cycle.
   * - Row pass of windowed work units, or of work units not yet dispatched
     - Not built. Single-window work units (``nv`` at most the window height, not hub pieces, not sampled) get their rows from the row pass of bw_edge at one rowidx beat per cycle, checked against the claims of their interval. Windowed units keep the rows of the scan, and no unit's rows are checked before it is dispatched.
   * - Own running destination per half of the aggregation lanes
     - Not built. A pair beat's second run that goes on into the next beat reaches 3.59 terms per cycle on the dense case of ``agg.test_gcn_rate``, which the two lane streams side by side would not raise for runs of about nine terms.
   * - BF16 interleave across work units
     - Not built. The reorder window of bw_agg (``bw_agg_reorder``, 32 entries, up to three BF16 runs) holds the items of one work unit and empties before the marker passes, so each work unit starts with one run open and ends with a drain (39 and 28 cycles of the two work units of ``agg.test_bf16_rate``).
   * - Layout of the whole block
     - ``make pnr`` passes five units alone (bw_mpu, bw_rob, bw_host, bw_marb whole and bw_pipe reduced). bw_cmd (whole), bw_edge, bw_gather and bw_agg (reduced) route and meet timing but have no equivalence verdict, bw_post (reduced) does not route and bw_comb is not laid out (see Layout below).

Weaknesses
----------

* Keeping a context whose half holds a work unit of more than 4,096 cycles of combination to one half spreads its weight reads over fewer spans. ``top_ports_b.test_class_order_full_queue`` and ``test_bank_rotation_across_batches``, which stall a port whenever feature and weight reads flow beside such a context, reached 7 of their 10 episodes in 40,000 cycles and saw the feature layer end first, so their split runs now use a feature layer of 2,000 vertices and 80,000 cycles (both pass at about 43,000 cycles).
* ``top_quiesce_races.test_kill_beside_held_burst`` aborts a context during a 4,500-cycle hold of AW. Whether a burst of the aborted context itself waits on AW at the abort depends on the design's timing. On the design as merged one does, so the test checks the bound of the specification that adds the rest of the hold, and the case of a killed group waiting only behind another context's burst is then checked by ``post_unit.test_kill_behind_held_burst`` alone.
* The clean-clone ``.ci/run`` of the design as it lands took 35 minutes 56 seconds on the idle 8-core machine, over the half hour that CI may take there. ``top_overlap_b`` alone runs 1,172 s, and the slower input stage of bw_comb lengthens the comb benches. Moving more of the long tests to ``make test-long`` was not done.
* The rules added to mend defects seen at the top level were not reviewed from the documents alone, as the design review asks of a change to the architecture: the arrival-order bits and the weight-half rule of bw_comb, the one-half rule for long combination, the interval close by combination of a context alone, the work-unit cap of rows over 256 bytes and the credit drop of a read-limited turn in the scheduler, the weight load at an interval's open beside another context in bw_comb, the read bound's beats per row ``P`` in place of the slot stride, the drop of a completion record killed before its burst is taken in bw_rob, the stored minimums of ``QUANTUM`` and ``RD_TB`` depth, and the dead beats and order numbers of the bw_post fronts. Each has the tests named on its unit page.
* ``top_combine_order.test_abort_under_aw_hold`` (an abort while AW is held low on both ports beside two other contexts) passes on the design before the arrival-order mend of bw_comb as well, so it does not reproduce the hang of two sides that each wait for an interval of the other. That hang and the wrong order are caught by ``comb_unit.test_order_after_many``, ``top_combine_order.test_order_four_contexts_bf16`` and ``top_combine_order_reduced.test_record_after_rows_mean_readout``.
* The 36-bit row offset add of bw_gather missed the clock by 0.35 ps on five endpoints in a synthesis of the unit alone (``make synth UNIT=bw_gather``), and the ring offset path of bw_cmd went from -225.7 to -243.4 ps. bw_edge, bw_comb and bw_post were not synthesized again after their offsets were widened, and no unit was synthesized after the other mends of this design.
* bw_edge groups a work unit's columns by its own second read of colptr and clamps each column from the raw previous pointer, so a colptr entry that is lower in that read than in the planner's read is not faulted. Every column stays inside the work unit's edge range, but a graph whose colptr changes while its layer runs can give overlapping columns whose lengths add up to more than the work unit's edges. Whether the queued edges of that slot then stay inside its region of the edge buffer was not checked. This was found by reading ``bw_edge_init``, and no test changes a colptr during a layer. The specification forbids such a change (Validation) but does not bound its effect.
* A dropped item of a killed context in the gather edge stage (a marker or an edge transfer at the head of the entry ring) waits for the read stage to move, and the read stage can hold a live context's choice while ``bw_agg`` stalls that context's beats. A killed context whose entries sit behind such a choice is then not idle until the live context's beats move, which counts against the 1,500-cycle quiesce. This was found by reading ``bw_gather_read``, and no test puts a killed context there. ``top_kill_stall`` and ``unit_gather.test_kill_shown_behind_pinned`` cover a killed context behind another context's pinned slots, not behind its stalled beats.
* The last complete ``make synth`` counts 1,283,177 registers in the block, 305,249 of them in bw_agg and 718,917 in bw_comb. In bw_agg the cores hold 198,592 (``u_acc`` and ``u_partial`` 73,728 each, BF16 lanes 29,568, INT8 lanes 8,192, written flags 8,192, select copies 2,304), the fold 83,632 and the queue 20,895. ``u_acc`` and ``u_partial`` stay in flip-flops because each copy is under the 4,096-bit threshold of the RAM wrapper.
* The INT8 fold of bw_agg, the four-lane pick of bw_edge, the gather edge stage, the BF16 path of bw_comb and the regions of bw_post have not been synthesized, so their timing at 425 MHz is unmeasured.
* A synthesis of bw_agg alone at the slow corner with the top's port budgets, run by hand outside the make targets on the final RTL of the changes to the failing paths above, misses the clock on three groups: the running-value select (``s2_select_reg``) into the compare, exponent difference and alignment of the first BF16 adder stage at -209 ps on 286 endpoints, which met before the lanes got their own selects, fold 1 to fold 2 of the INT8 fold (``u_fold.term_reg`` to ``pair_reg``) at -83 ps on 284 endpoints, which was -96 ps before the changes, and the two BF16 adder stages given in the table above. The worst slack of these runs moved by up to 40 ps between runs of similar RTL, and synthesis's own estimate of the miss (152 ps before the changes, 22 ps after) does not agree with its path report. A synthesis of bw_gather alone showed several thousand failing endpoints that the full-size run did not report, at slacks that changed from run to run, so unit runs of bw_gather are not a guide for that unit.
* bw_comb keeps 32 BF16 input lanes and 16-bit activation banks beside the INT8 path in each of its two input stages.
* A chained interval waits for the hidden-row report without a time limit, and only a kill of its owner ends the wait. While it waits with the other half also held, no new interval can be aggregated.
* bw_pipe relies on bw_post to write every granule of ``pad16(hidden)`` of each hidden row. A granule that is never written shows the half's earlier contents.
* The aggregation estimate is one cycle per term and 256 bytes of row, which is four times the rate of resident 128-byte INT8 rows. After its row pass a work unit of a layer whose rows bw_gather can pair is counted at half in the owed time, and other units keep the whole estimate while their rows hit.
* The in-flight limit counts charge, which is an estimate, so an engine slower than its estimate puts more real engine time ahead of a newcomer than the limit.
* When the entries of a ring, plan or weight lane of bw_marb at a port all hold held reads, a read of another context that reaches the lane releases one of them, so it is taken and issues within 100 cycles. A held read at the head of the lane's requester is not released, so reads of other contexts queued behind it in the same requester wait until its bucket refills. Each release also puts the held context further into debt than the read bound of the specification allows without it.
* Weight reads of a read-limited context wait for its bucket. A loader of bw_comb offers a read only while its context has free read beats in bw_marb (from 14 free beats, while bw_marb holds reads below 12), so a load can wait until a work unit retires while the free beats sit at 12 or 13, and a read offered just before a reservation can still wait briefly in bw_marb (by reasoning). The later passes of a streamed matrix of a read-limited context wait for the bucket while its interval holds its side of bw_comb (by reasoning, not tested), and a small first interval keeps its half until its weights are loaded, about 1,000 to 2,700 cycles for 500 by 128.
* ``top_shares.test_shares_read_limited`` and ``top_shares_b.test_shares_unlimited`` meet 5% in all 33 windows, both at 4.9% worst. The margin is thin, because a round of the scheduler on these layers still takes about 2,200 cycles and one turn of a weight-1 context is about 5% of its share in a window (bw_cmd page, Shares over a short window). Other seeds, memories and window placements were not run, and a round longer by a tenth would miss. Issuing an interval's first work unit before its half is free would shorten the round further, but as tried it let one context's slow half stop every other context, and it is not built.
* A read-limited context that shares the block gets one turn per round, and its turn ends by the keep rule once its bucket holds no further work unit, while the other contexts' turns run their whole credit. Each turn starts with a whole credit, but a context whose credit needs more beats of bound than its depth still falls below its weight share (see ``top_shares.test_shares_read_limited`` above), and its layer time follows the other contexts' turns rather than its rates. The wait bound of the specification does not cover it, because a context waiting for its read bucket is not backlogged. In release probe seed 127 the reopened context spent about 51,800 of its first 100,000 cycles eligible without a turn (measured before turns started with a whole credit). On the layers of ``top_shares.test_shares_read_limited`` a turn can take six work units from a full bucket, so by the arithmetic of the bw_cmd page (Shares of read-limited contexts) a context of weight 6 or more at ``QUANTUM`` 64 falls short. No test runs that case.
* The weight-half rule of bw_comb holds a planner back only from the cycle the other side's planner takes up a streamed first pass. A side that already holds both halves by then (its own job and a preload) is not made to give one up, so if its jobs wait behind that group's beats in ``bw_post`` a hang of the same kind as the one mended could still arise, and the ``one_half_beside_group`` assertions would fire. It was found by reasoning, and no bench reached it. Counting a group from its first pass also stops a preload beside it earlier than before, which can cost consecutive streamed intervals of one context on alternate sides some overlap. No test measures that.
* Between the two passes of a chained (GIN MLP) interval no combination table entry is open, so the first pass of the context's next interval can run before the second pass of the previous one, which then waits for it. The output writes stay in order, and the bw_comb checker checks the order of the beats of each pass, but the ordering rule of the bw_comb page (the intervals of one context run in arrival order) does not hold pass by pass for chained layers. No deadlock was found. It was found by reading, and no test looks for it.
* The ``cr_held`` assertion of the bw_comb checker skips every cycle in which the context's kill is asserted, although a killed read may only be withdrawn in the cycle after the kill rises, so a killed read held for several cycles and then changed would pass it. The RTL withdraws in that cycle.
* The ``context_in_order`` assertion of the bw_comb checker takes "unfinished" from the RTL's own entry-open flag, so an entry that the RTL counts as finished too early would pass it.
* A read-limited context is kept to one half with rows, so its intervals no longer overlap each other's combination, and its layers are slower where combination or weights, rather than its bucket, set its pace. No test measures that cost.
* Release probe seed 127 (``top_release_e``, in ``make test-long``) passes, but its reopened context, limited to 8 read and 8 write beats per 16 cycles, completes its two layers at cycle 118,338 of the probe's 120,000-cycle watchdog (138,434 before the half rule and the open hub interval). Most of its time goes to the cause that is not fixed: while six contexts run, each of its turns ends after one or two hub pieces by the keep rule, and it waits a whole round of the other contexts' turns for the next (see the weakness above). A small change in the other contexts' timing can take it past the watchdog.
* A read-limited layer alone can take longer than the completion bound of the bw_cmd page (Completion bound of a read-limited layer), which holds only where dispatch waits on the bucket alone. At depths of 64 and 128 beats and rates of 2 to 16 beats per 16 cycles, each work unit closes its interval and waits for a half of its own context, and a layer of 40 to 80 vertices alone can take well over twice the bound, which no figure limits there. At rate 8 and depth 64, 79 vertices of a few in-edges each (BF16 SUM with self loops, 37 to 14) took 18,850 cycles, more than 2.6 times a bound of at most 7,046, and 77 vertices (INT8 SUM_COEF with self loops, 100 to 25) took 17,870, more than 2.4 times a bound of at most 7,318. In a top-level run at rate 8 and depth 64, a layer of 66 vertices, INT8 100 to 21, took 10,769 cycles against a bound of 5,403. No test of the testbench measures this case.
* Within a turn that keeps a hub interval open, the read-limited context of ``top_release_d.test_reopened_limited_hub_pieces`` (depth 256) has only a few pieces in flight, because each piece reserves its whole read bound until it retires, although its rows are mostly resident and it reads far fewer.
* While no other context is eligible, a read-limited context keeps an interval of hub pieces open and waits in its turn for its bucket. A context that becomes eligible then waits up to the refill of one work unit's need before that interval closes, about ``depth * 16 / rate`` cycles at most.
* The requirements' own example (``top_long.test_requirements_example``, 19,717 vertices at 8 read beats per 16 cycles) was not run, so the README gives no cycle count for it. Its 1,999 work units and unreserved reads come to about 919,000 beats, about 1.84 million cycles at its read rate by the bound of the bw_cmd page (computed for its graph outside the simulator), on top of about 617 groups of 1,000 cycles of combination.
* The binary32 multiplier ``bw_comb_fmul`` failed in a synthesis of 32 BF16 lanes alone, its 24 x 12 products by -125 ps and its rounding stage by -49 ps. It now forms eight 12 x 6 products, and the exponent range checks for the three normalization steps are made in the sum stage, with the latency unchanged at three cycles. A synthesis of one ``bw_comb_flane`` alone at the slow corner, run by hand with the top's port budgets, went from -66.5 ps (the products) to +71.8 ps (the sum stage now the worst), and the lane area grew from 305 to 349 square microns. The 32-lane run was not repeated, and the full-size figure is not re-measured yet.
* Synthesis of one unit alone gives slacks that move by 100 ps or more between runs of nearly the same design, because the synthesis spreads its effort over the whole unit. The figures in the table above are from single runs.
* The pipeline model of bw_rob in ``model/`` has the input register and the ID picked a cycle ahead, but ``make model`` runs it with OKAY responses only, because with error responses it took 586 s. That run, made once by hand, found no error, so error beats in the pipeline are checked by a run outside the make target.
* In bw_post, a context in write debt whose output-buffer region is full holds its own tile stream, and the later intervals of its aggregation-buffer half, until its bucket refills. A group of more than 512 buffer beats waits for both regions to empty, and in split mode it can wait until the other context's interval ends.
* bw_comb keeps an input stage and a tile output per side, so their lanes, dividers, activation banks and sum FIFOs are there twice. Their area has not been measured.
* A change between joined and split mode waits for 128 cycles without an issue. The mode follows which side has a tile ready, so a side that often waits for its input slot or its stream can make the array change mode often. ``top_aggpath.test_mode_change_cost`` measured 43.7 cycles per vertex for INT8 500 to 128 beside seven short intervals of another context, one per 800 cycles, against 31.25 at the specification's rate, about 340 cycles per short interval (design review, case S5). The interface specification gives no limit, so the figure is only reported.
* The array mode of bw_comb is decided in the cycle of a tile's first issue: the grant depends on both sides' states, the room of both tile outputs and the order of their intervals, and it enables the activation and weight reads in the same cycle. This path has not been synthesized, and it may need the grant registered one cycle ahead (found by reasoning).
* A tile starts only with room for 32 rows in its side's tile output, and a tile of a younger interval keeps its rows there until the other stream has sent every older beat of its context. Short tiles meet the rate only while ``bw_post`` takes about one beat per cycle. The rate tests of ``comb_bf16`` and ``top_comb_rate`` run without backpressure on the tile streams, so no test measures short tiles under backpressure.
* The refill of an activation slot from the start of the sequencer's last sweep with its park queue, the reads of two blocks per request and the order wait at the tile output have not had an independent design review, and the changed sequencer, input stage, ``bw_pipe`` and tile output have not been synthesized. bw_post's writer, which requests bursts ahead of their data, has not been synthesized either. The order wait adds an 8-to-1 select of four bits and a 4-bit subtract in front of ``m_tile_valid``. A reading of the input stage estimates the path from the park queue's head through the 5-bit block add, the 11-bit compare with ``slot_drained``, the 781-bit row select and the diagonal rotate into the bank write registers at about 1.9 to 2.1 ns of the 2.353 ns period. Registering the selected row before the rotate would cut it, because ``slot_drained`` only grows within a slot, but it was not done. The bank address register and bank address wire of the input stage keep literal widths (11 and 10 bits) where named widths are the house style. The planner's cell size adds 32 constant comparators and a 32-input count at layer start, also not synthesized.
* The edge count of ``top_targets.test_fairness_share`` (``_edges_fetched``) keeps a watermark of the rowidx entries read and counts only reads above it, because it takes a context's rowidx reads to be in ascending order. A beat read after a later beat of the same array, as two work units of one context in flight could do, would not be counted. The ``top_shares`` tests count every first read of a beat instead, and in their first window the two counts agreed. Whether such a read order occurs in ``test_fairness_share`` was not checked.
* A side of bw_comb whose next tile is always ready can keep the array joined under its layer, so another context's interval waits for that whole layer instead of splitting the array. It was seen with four activation slots for short rows, which are not built for that reason: in ``top_split_c.test_split_gin_beside_gcn`` the GIN chain's first tile came only after the plain layer's last. With two slots refilled from the start of each last sweep, a side of one short tile per group is also ready between groups, and that test passes (``make bench-top_split_c``). Whether other layers whose slots are always ready hold the array joined in the same way was not checked, and no test looks for it.
* A reading of the short-tile changes of bw_comb found that the input stage clears the ready flag of a slot the sequencer has just left one cycle late, so the sequencer's step from one group to the next could read the stale flag. Only the floor of 66 cycles per tile keeps that from happening. It also found a path that may not meet 425 MHz and was not synthesized: the read position of bw_post's writer now sits in front of its bank read addresses.
* bw_agg runs sparse work units at 2.41 terms per cycle in ``agg.test_gcn_rate`` and runs of one term at two terms per cycle in ``agg.test_short_runs_rate``, because a beat holds at most two destination runs and bw_pipe takes one partial read and one row write, each of at most two rows, per cycle. Pair beats leave the port-utilization figure at 35.7% (``make bench-top_targets``, the same 9,517 read beats over 13,315 aggregation cycles as before), because the 2,048 sources of the target graph fit one window, so its runs are whole columns of about nine terms.
* Pair beats have not been synthesized in bw_agg and bw_gather, and two of their paths may not meet 425 MHz (found by reasoning). ``s_feat_ready`` of bw_agg now depends on the partial-row request, which compares both destinations with the writes of every stage and queue slot, and it reaches the output stage of bw_gather in the same cycle. The edge stage of bw_gather picks the second run after the first run's lanes are known. The eight partial rows per core also add 32,768 flip-flops to bw_agg, counted from the declarations.
* In the hand synthesis of bw_pipe alone (unit port budgets, outside the make targets), the pair steering of the bank write ports grew the unit from 283,710 to 423,632 cells and from 323,197 to 339,361 um2. Thirteen endpoints still fail there, all granule products of accesses accepted from a port (partial read at -265 ps, row write at -161 ps, hidden write). The same products met in the full-size run, whose ports arrive earlier than the unit budget, so they were left as they are. Before the change the ``ctx_kill`` input also reached the bank write data at -215 ps on 4,632 endpoints, which the state-based steering removed.
* The pair-beat change to bw_gather, bw_agg and bw_pipe has not had an independent design review.
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler covers kills, layer ends, read reservation and retire corrections only to depth 10. The unbounded proof ties them off, because it did not finish with the first three free in 27 minutes, nor with retire corrections free in 30 minutes. With corrections the harness asserts the bound per round, not the number of rounds. The window proof of bw_mpu is bounded at depth 8.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* bw_gather takes rows that miss at about one per cycle (0.97 to 1.17 in ``unit_gather.test_row_rate``), because its fetch jobs leave as one read request per cycle and each of its eight banks queues only four jobs. Rows that hit reach 3.84 rows per cycle when scattered, because rows of one bank wait for the next cycle, and rows of the next transfer join only within the same window, so windows of one or two rows stay at one transfer per cycle.
* bw_gather takes fetch jobs from its eight bank queues in turn rather than in the order of the rows, so a row of a later window can be fetched ahead of an earlier one by up to the depth of the queues. ``unit_gather.test_throughput`` reports 0.29 terms per cycle (14,319 cycles) at rows of 500 bytes, where a single queue in row order with one row per transfer gave 0.30 (13,627 cycles). Which of the two changes costs the difference was not measured.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order, and one context's slow writes on a port delay the acknowledgements of the others.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* The victim tests of ``top_isolation`` give the shared run 3.0 times the solo time. A slower victim is reported as above 3.0 times, not measured.
* ``top_targets.test_fairness_share`` takes the charge bound ``C`` of the wait bound at ``WU_CAP`` times four cycles, which covers a unit charged up to four times its estimate at retire.
* The scheduler charges a unit only the measured cycles beyond twice its aggregation estimate. A context whose units take between one and two times their estimate can therefore use up to twice its weight share of aggregation time, while its share of dispatched terms stays its weight share.
* The fairness test reads bw_cmd's dispatch handshake, the one internal signal that a top-level test reads.
* The timing of ``make synth`` is taken before layout. Hold is not timed there, so the minimum input and output delays of ``syn/bw_gnn.sdc`` are not yet checked, and the reset is untimed until a buffer tree is built.
* The synthesis tool estimates the wires of a path from the area of the netlist it times, so one path has a slack per netlist. ``u_mpu``'s worst path measures -1.3 ps in the synthesis of bw_mpu alone and -224.4 ps in the joined piece of 2.26 million cells, and the interface netlist of bw_rob times its worst input path 5.0 ps better than its whole netlist. The paths within a unit are timed in the unit's own synthesis and the paths between units in pieces of 2.26 and 1.09 million cells, both smaller than the block's 7.47 million, so ``make synth`` likely understates the wire delay of the whole block. The whole joined netlist would need about 35 GB in the synthesis tool, which the 16 GB limit of a step does not allow.
* The BF16 bias adder of bw_post behind the front pick (``u_intake.pick_reg`` to ``u_bias.smaller1_reg``) measured -85.1 ps in ``make synth`` and -333.4 ps in ``make synth UNIT=bw_post`` after a change confined to the intake's vertex products, which was then not kept. Slacks of unchanged logic move by this much between synthesis runs, so a fix is judged only by the path it aims at.
* In ``make synth`` the paths between units are timed on interface netlists of the six large units: the cells between their ports and their first registers, with the other readers of those nets as loads and their outputs open. An input of such a cell that comes from a cell left out is undriven in the join. No comparison of a large unit's port paths between its interface and its whole netlist was made, only of bw_rob's.
* The inputs of a unit that another unit drives from logic are listed in ``syn/unit_inputs.sdc`` by the port-driver script, without a reason per port.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags. With two tags no read ever waits in the input register, so ``make model`` does not reach the rules the input register adds. With three tags the model ran past 456 s and was stopped, and only copies with those rules broken on purpose were run, each failing within five cycles.
* The overlap checks of ``top_split`` read the tile handshake of bw_comb, an internal interface. The stimuli post the second context once the first has tile beats. In ``test_split_abort_waiting_interval`` the aborted context had no tile beat at the abort, but the test does not check where its interval was, so whether it waited in bw_comb behind the other context was not observed at the top level. ``comb_unit.test_kill_behind`` covers that case in the unit.
* ``top_split.test_split_int8_bf16`` and ``test_split_gin_beside_gcn_bf16`` report the overlap of their intervals without requiring it.
* The fault tests of ``top_split`` fault a context in the layer after the one that was combined beside the other context. A fault inside the same layer would need a third aggregation-buffer half while both halves are in combination.
* The tile trace of the top-level benches keeps an interval of a killed context open, so the beats of the same context and half after a reopen join that interval. The split checks count only intervals that started before the kill.
* The half count after a row pass is not a worst case. Rows that share input-buffer banks, a run of one term before a long run, and runs of one parity can take up to twice the counted time (interface specification, Work units and scheduling). No test covers them.
* With two reported hub pieces the scheduler loads a third piece at the first piece's first term, and after a short piece it loads the next hub's piece at the first piece's row-pass report, about 4,100 estimate cycles more ahead of a newcomer than with whole charges (design review, case R4-1). They stand on resident rows, and ``top_isolation_c.test_victim_after_hub_row_passes`` measures 1.22 times solo, but no test places the newcomer exactly behind them.
* Where the edge scan keeps pace with the engine, the row-pass report comes 100 to 400 cycles after the previous unit retires, so the half count changes no victim time (a probe of the dense aggressor of ``top_isolation_c``).
* The single-window pass of bw_edge now reads its RAMs at the cursor's beat, and its reduced unit meets the clock in layout. The full-size ``make synth`` fails worst in bw_edge (-606.1 ps, 50,639 endpoints), on paths from the rowidx RAM's read register to the window end of the scan.
* A fault of the edge, gather, combination or output traffic is taken to belong to the layer after the context's last done, because the scheduler starts no work unit of a layer before the done of the layer before it. A read of a layer whose error response arrives after that layer's done would be held as a fault of the next layer. No unit reads for a layer after its done, by reasoning, and no test makes one.
* The layer tag of a fault is three bits, which tells apart the seven layers a context can have between its last record and its next descriptor (interface specification, Faults of a later layer). No test fills all four completion slots with a descriptor fault held.
* ``top_kill_stall.test_kill_behind_full_slots`` kills a context whose own rows wait for slots that another context's windows pin, which the kill releases, and it passed on the design before the gather kill rule as well (run on a copy), so it does not show the rule. Two top-level probes that tried to hold a killed context's transfer behind another context's held rows never reached that state in 40,000 cycles, so only ``unit_gather.test_kill_shown_behind_pinned`` covers it.
* bw_post holds back the completion of a context after an error write response (design review, case L3). ``post_unit.test_write_error`` checks it in the unit, and the release probe's seeds that showed it (104 and 124 of ``top_release_long``) pass since, but no directed top-level test puts the error on a layer's last write.
* The swap of a continued pair run in bw_agg adds a path from the upper cores' lane sums into the lower cores' adders. ``make synth UNIT=bw_agg_core`` reads -125.7 ps on 210 endpoints against -53.8 ps on 27 before the change (design review, case E5). The whole of bw_agg with the swap and the reorder window has not been synthesized.
* The reorder window's outputs arrive at up to 22% of the period in a synthesis of the window alone, run by hand outside the make targets (+275 ps of slack, 32,484 cells), and the engine input logic behind them (partial-row request, ``s_feat_ready``) has not been timed with it. Its RAM maps to 33 register-file macros with 32 of their 128 words used.
* The continued pair run of bw_gather and bw_agg, the single-window pass of bw_edge and the BF16 reorder window have not had an independent design review. Their designers' cases are E1 to E7 of the design review.
* In the dense case of ``unit_gather.test_read_rate``, beats that stop mid-run at a bank conflict account for 189 of its 264 empty term places (a histogram probe). The read-ahead count of the gather pick (``AHEAD``, 4) was not raised.
* ``agg.test_bf16_rate`` refuses no row writes.
* No mutant row lies in the logic of the redesigns before the row pass (edge regions per slot, kill items, the gather pick and beat, the owed-time limit, the single-window pass, the continued pair run, the reorder window). The third draw filled the table to 30 rows, 15 in control logic, before it reached those lines. Six rows (m37 to m42) were drawn on the row pass alone with ``dv/mutants/draw.py --new``.
* ``rtl/bw_gather.v`` (about 870 lines) and ``rtl/bw_edge.v`` (about 1,020 lines with the turn pointer of the row queue and the written bits of the row pass) exceed the 600-line guide and are not split. ``rtl/bw_agg.v`` was split along its pipeline and holds 706 lines, most of them ports and instance connections.
* The interface specification gives no order among aged reads and no bound at the ports on the wait of an aged request, because the age of a request is not visible there. Aged reads go before aged writes, so while a port is held often and its reads keep ageing, a write has no bound on its wait (by reasoning). ``top_ports.test_aging_reads_before_writes`` checks only that reads go first.
* ``top_ports.test_aging_reads_before_writes`` takes reads at the pulse before a write and at the two after it as proof that aged reads were pending. A read that arrives less than ``AGING`` cycles before a pulse is not aged, and a write may then go first. With the default port mask, where row reads wait for edges read through the stalled port, the check flagged two writes taken with reads around them, which this can explain. The test therefore keeps edges on the other port.
* The interface specification does not say where a descriptor, colptr or weight read of a read-limited context waits while fewer than eight beats are free, nor whether such a read may delay the reads of other contexts from the same requester (design review, case S3). The specification bounds no context's layer time beside another, so ``top_ports.test_throttled_reads_beside_unlimited`` uses the 2.2 times solo of the requirements. With one layer of 96 vertices it fails at 2.79 times (listed above). Earlier versions of the test with two layers measured 2.07 times for 96 vertices and 1.83 times for 160 vertices, because the weight loads are then a smaller part of the time. Nothing at the ports shows whether the limited context's held reads filled the weight lane, so the cause is taken from the design review and was not traced.
* The specification gives no figure for how close a backlogged context must come to its read or write rate, so ``top_ports`` reports the achieved rates without a limit.
* The specification gives no bound on the write beats of a write-limited context in a span of ``T`` cycles. ``top_ports.test_write_bucket`` checks a bound derived from the dispatch rule (depth plus rate times ``T`` / 16 plus the rows of the in-flight limit, of both aggregation-buffer halves and of one output-buffer region), which an unthrottled context would exceed only over long spans.
* A request keeps the port of the ``PORT_MASK`` in force when the arbiter accepted it, and the interface specification bounds those that may leave on the old port after a write by the arbiter's entries (21 reads and 5 bursts per port), with no bound in cycles. ``top_ports.test_port_and_bank_remap`` accepts either port for two cycles after the write's response and, after that, only old-mask requests on port 1 within that count. On the merged design two reads left on port 1 three cycles after the response, which the earlier two-cycle allowance of the test had refused.
* A synthesis of bw_edge alone at 425 MHz with the port delays of the top level, which is not a make target, still fails on the rank write address of the sampled sort (``u_scan.u_sort.index_reg`` to the sorted RAM) and on paths from ``ctx_kill`` and ``cfg_win_base``. Those two ports carry the top level's input delay there, while in the block they come straight from registers of bw_host, so only the full-size run can tell whether these paths fail.
* A write-limited context no longer takes the second aggregation-buffer half (design review, case S2), but it keeps its one half until combination has taken every row, which waits for its writes. An interval of 1,024 rows of 512 bytes at 1 beat per 16 cycles holds that half for about 112,000 cycles (by reasoning), and during that time every other context shares the remaining half.
* Held weight and ring reads of a read-limited context that fill the entries of their lane in bw_marb are released one at a time for a read of another context that reaches the lane (design review, case S3). ``unit_marb.test_held_lane_other_context`` covers the ring lane in the unit bench, and ``top_ports.test_throttled_reads_beside_unlimited`` passes at 1.02 times solo since the fix of case P4. No top-level test runs several rings against a throttled context.
* In split mode a side has one weight half, so a matrix of two passes is reloaded for every group of 32 vertices and the load does not overlap compute (design review, case S6). ``top_aggpath.test_split_two_pass_matrix`` measured 211 cycles per vertex for INT8 300 to 600 over 64 vertices, about half of them beside another context, against 87.9 at the specification's 2,048 MACs per cycle. The interface specification gives no limit for a split side, so the figure is only reported.
* bw_comb holds 718,917 flip-flops (``make synth``). A count of register bits from an elaboration by hand, outside the make targets, gives 634,000: INT8 processing elements 208,896, INT8 skews and readout 59,520, the BF16 array 198,764 (with about 65,500 cluster accumulators more), the two input stages 116,794, the two sequencers with tile outputs 39,672 and the weight buffer and loaders 10,209. One BF16 lane set shared by both sides (BF16 never runs split), interval tables that keep only the fields they use, and an activation skew in the bank read addresses are candidates, none of them made.
* The tests of ``top_aggpath`` aim at transfers that carry terms of several destinations, at four rows per transfer between bw_edge and bw_gather and at the sort by source row, but those are internal and the tests check only the outputs, the port rules and the write trace. Whether a run actually reached those cases was not observed.
* ``top_aggpath.test_short_runs_windows`` sizes its layers from the window height of the bw_edge and bw_gather pages (2,048 rows at flen_in 16, 1,024 at flen_in 100), because the interface specification does not define windows. The short-run sweeps of ``top_aggpath`` use 192 INT8 and 64 BF16 vertices per layer, fewer rows than one window, so there the sources spread over one window only.
* ``top_aggpath.test_sparse_hub_two_contexts`` uses 8,192 vertices. The context's 64 MB region would hold about 1.8 million vertices at flen 16 (about 36 bytes per vertex over the four windows), but every vertex costs half a cycle of combination at flen 16, so the size is set by simulation time.
* ``make bench-top_aggpath`` took 639 s of wall time on the shared 8-core machine with one other simulation beside it (59 s to 125 s per test), and 1,007 s in an earlier run with more load. CI aims at ten minutes for the whole of ``make test``, and this bench alone takes most of that.

* Pending requests are not visible at the ports. The top-level order checks of ``top_ports`` take a class as pending at a release only when it was read at least twice in the 400 cycles before the stall and its fourth read (first for edges) comes within 40 reads, they check the bank rotation only inside the two batches after a release, and the limit of 7 bursts in ``test_read_held_beside_write`` assumes that reads were pending whenever a new batch formed. The checks therefore depend on requesters staying busy on the stalled port, which the specification does not bound, and a batch can hold fewer than 4 reads of a busy requester.
* bw_edge keeps its queued edges in one region per slot, 224 KB against 28 KB before. A shared pool of blocks of about 84 KB is the alternative and is not built. ``bw_edge_queue`` and ``bw_edge_run`` are not synthesized, and the first step of the head minimum misses the clock by 242.7 ps in a unit synthesis by hand (``window_end`` fans out to 1,024 compares).
* A killed context's row or edge transfer that bw_edge already shows to bw_gather keeps the context busy until it is taken, and nothing bounds that wait.
* The 12 slot lookups of the new gather read path feed the beat pick and the bank read addresses in the same cycle, and its 12,288 bits of staging words and its 512-entry fill table are in flip-flops. None of it has been synthesized at full size.
* After the half of a rate-limited context began to count only intervals with rows, the unbounded task of the scheduler proof (``make proof-bw_cmd_sched.prove``) gave no verdict within its 30-minute limit on a machine loaded with other simulations, where it had passed in 13 minutes before. Its bounded task (depth 10) passed on the changed design. The unbounded proof is therefore undecided for this design, and it was not run again on an idle machine.
* The proof of the scheduler's wait bound leaves the engine's progress input free only in its bounded task (depth 10). The unbounded task ties it off, because with it free the task did not finish in 30 minutes.
* The retire refund of the scheduler now comes from a register of its context, one cycle later, for timing. The path has not been synthesized again.
* A read-limited context can still hold both aggregation-buffer halves when a new interval of it is dispatched while its previous one waits for its weights (by reasoning, design review case P4).
* ``unit_cmd.test_read_limited_turn_yields`` tells the old and the new scheduler apart only by its count of held beats, not by its gap check.
* The synthesis tool's own estimate of the clock (its layout estimate) says met or near where its reports miss, and on bw_post and the INT8 fold of bw_agg it builds the final adders of small multipliers as ripple chains. The per-consumer copies of the kill and the window bases only shorten wires, so only a layout can show their effect.

Layout
------

``make pnr`` takes all eleven units, each alone with the constraints of ``pnr/unit.sdc`` (see the layout guide, ``doc/layout.rst``). This was the second and last attempt at laying out every unit. bw_mpu, bw_rob, bw_host, bw_marb and the reduced bw_pipe pass every rule. The rows below are its misses and the checks it leaves out.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check or unit
     - Reason
   * - bw_cmd (``make pnr UNIT=bw_cmd``, laid out whole)
     - Missed after two attempts. Every net is routed with no router violation, and setup and hold are met at both corners (89.6 ps setup at WC, 8.4 ps hold at BC, 146,642 cells after layout). The proof that the routed netlist equals its RTL gave no verdict within the 1,200 s of ``make pnr``, nor in two runs by hand of 2,660 s (both designs started from reset) and 2,072 s (registers without a reset also free), which is not a pass. Proving its submodules one at a time after a hierarchical synthesis was not tried. The layout predates two small changes to bw_cmd (the interval divider sized from the half size and the work-unit cut at ``BW_EDGE_COLUMNS``), so its figures are of the RTL before them.
   * - bw_edge (``make pnr UNIT=bw_edge``, reduced)
     - Missed after two attempts on the proof alone. At four slots, 128 columns and a work-unit cap of 512 (162,765 cells in synthesis, 116 register files) every net is routed with no router violation, and the slacks are +46.7 ps setup and +39.5 ps hold at WC and +239.2 ps and +2.8 ps at BC. The proof gave no verdict at 1,200 s, nor at 900 s with both designs started from reset, with 35,480 compare points left open. The unit synthesis estimate of the reduced unit still reads -234 ps, on the path from the colptr window head to the held group, although the layout meets the clock. The cell count is above the aim of 40,000 to 120,000 of a reduced unit.
   * - bw_gather (``make pnr UNIT=bw_gather``, reduced)
     - Missed after two attempts on the proof alone. At 512 slots on 8 banks, 64 fill entries and 64 credits (168,153 cells in synthesis, 86 register files) every net is routed with no router violation, and the slacks are +73.8 ps setup and +28.9 ps hold at WC and +248.2 ps and +12.1 ps at BC. The equivalence checker was stopped by the kernel at 15.7 GB after 12 minutes, so the proof gave no verdict. The full-size unit has not been synthesized with ``make synth UNIT=bw_gather`` since its edge stage was pipelined, and the reduced unit is above the aim of 120,000 cells, mostly from the 1,247-bit work-unit info held in six registers.
   * - bw_agg (``make pnr UNIT=bw_agg``, reduced)
     - Missed after two attempts on the proof alone. At 64 lanes (four cores) and four partial-row slots (350,809 cells in synthesis, 81 register files) every net is routed with no router violation, and the slacks are +74.1 ps setup and +26.2 ps hold at WC and +255.6 ps and +9.8 ps at BC. The proof gave no verdict within 1,200 s. The reduced unit is about three times the aim, because its fold, partial rows and item queue scale with the shared lane count of 64.
   * - bw_post (``make pnr UNIT=bw_post``, reduced)
     - Missed after two attempts. At 32 output columns (263,702 cells and 608 register files in synthesis, 512 of them the 64 byte banks of the output buffer, each built from eight 128 by 64 register files) detailed routing stopped at 20,764 violations with nets unrouted, so there is no final report and no proof. The run used the earlier port constraints, under which global routing read -509.9 ps on a path from the write-data read pointer to ``m_wd_data``. Its reset check passed. It was not run again with the new constraints and pin-column blockage.
   * - bw_comb (``make pnr UNIT=bw_comb PNR_LAYOUT=0``, reduced)
     - Not laid out. At a 16 by 32 INT8 array and an 8 by 16 BF16 array, synthesis still gives 1,124,286 cells (238,991 registers, 64 RAM macros and 700 register files), ten times the aim, because the two arrays and the two input stages scale with the shared sizes and no depth of the unit is large. The estimate misses by 53 ps on a path from ``rst_n`` to ``m_rd_valid``. Its reset check passed.
   * - Top-level test of the synthesized netlist (``make netlist-top``)
     - Not passed. The reduced block is synthesized one unit at a time and joined (2,384,222 cells, 247 s and 3.8 GB), but its simulation was stopped by the kernel at 13.6 GB, because the simulator's access for the testbench grows far past the netlist's own build (bw_comb's netlist alone builds in 1.4 GB and passed 7 GB with the testbench attached). The smoke test passes on the reduced RTL (``top_smoke`` in ``make test``, 1,587 cycles for the layer), and ``make bench-netlist_top_UNIT`` runs it with one unit's netlist swapped in.
   * - Release 1.0
     - Not stated. Features listed above are not built, bw_cmd, bw_edge, bw_gather, bw_agg, bw_post and bw_comb do not pass ``make pnr``, no top-level test has passed on a synthesized netlist, and the full-size block misses the clock in ``make synth`` (-606.1 ps).
   * - Port hold budget between units
     - A unit assumes its inputs change no earlier than 5% of the period after the far clock edge, and its neighbour may change its outputs up to 5% before that edge. A path from a register of one unit straight into a register of the next is then held only by the clock-to-output time, which no unit layout checks.
   * - One virtual clock latency for every unit
     - ``pnr/unit.sdc`` times the ports against a virtual clock with a source latency of 155 ps, which lies within the trees of the four small units (137 to 205 ps at WC). The trees of the engine units reach 286 to 632 ps at WC, so their inputs still take tens of thousands of hold buffers (bw_edge 24,415 and 5,137). A latency per unit is not done. ``syn/unit.sdc``, used by ``make synth UNIT=name``, still times against the ideal clock.
   * - bw_marb setup margin at WC (``make pnr UNIT=bw_marb``)
     - The layout passes every rule with 68.6 ps of setup slack at WC. The worst path runs from the entry flags through the choice to ``m_ar0_addr`` and ``m_ar1_addr``, which have no register, so a small change to the choice can miss again.
   * - Reduced unit rates
     - The reduced benches (``comb_bf16_reduced``, ``agg_reduced``, ``unit_edge_reduced``, ``unit_gather_reduced``) check function only, and skip or leave out the rate tests, so no rate is measured at the reduced sizes. bw_comb is built only for ``BW_PIPE_ELEMS`` of 16 or 32 and ``BW_TILE_OUT`` of 32 or 64, and no elaboration check refuses other values.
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
* The read-port target is met on the target layer (88.4%, ``top_targets.test_port_utilization``) with no margin to spare in the dispatch of ``bw_cmd``: the second interval's second work unit is dispatched only when the first interval has retired, and the tail after it is the fetch and row pass of two units. The bw_cmd page still describes the row pass as not built and works with 9,509 beats, an earlier build's count (design review, case E6). That page belongs to the scheduler and was left as it is.
* A miss of a layer with ``nv`` above the window height waits until a kept interval of the other half retires, instead of for the pin of one window, and every row behind it waits too (design review, case E4). No test measures that case. ``top_targets.test_victim_slowdown`` reads 1.97 times solo on the design as it stands (1.84 on an earlier design with the row pass), against 1.64 before the row pass, and ``test_fairness_share`` 2.3%.
* The row pass of bw_edge (``bw_edge_rows``, a second copy of the rowidx slot RAM of 1,081,344 bits, 2,112 written bits and two claims bitmaps of 2,048 bits with 16 lookups per cycle) has not been synthesized. Its stage load goes from the RAM's read register through the bitmap lookups and 120 lane compares in one cycle, and the written bit of its next beat is a 2,112-to-1 select ahead of the read enable.
* A context whose half holds a work unit whose combination estimate set a charge of 4,096 cycles or more, which only a layer whose single group of 32 vertices combines for that long has, waits for that half even when it is alone (bw_cmd page, Intervals and halves), so its next interval's reads and aggregation do not overlap that combination. Two INT8 1,024 to 256 layers alone (``make bench-top_wide_alone``) lost nothing to that rule on an earlier design of it (97,778 cycles against 98,101), and they were not run again. A context alone closes intervals of units that the combination estimate sets at 4,096 cycles of combination, so rows shared by neighbouring intervals are read again: INT8 500 to 128 alone (2,048 vertices, ``make bench-top_overlap_b``) keeps the read ports busy on 75.5% of its feature-read span, the figure stated before, but takes 97,691 cycles from doorbell to record, against 77,065 when such a context held both halves with intervals of 256 vertices. An INT8 GIN chain alone (512, 512 and 512) was not measured again. While another context is open, a context whose half holds more than 4,096 cycles of such combination waits for that half, so it loses the overlap then. A context opened beside a layer whose units the aggregation estimate sets, alone until then, can find both halves held for one interval of a whole cell (8,192 cycles of combination estimate at INT8 128 to 128), and no test measures that case. Work units of rows up to 256 bytes keep ``WU_CAP`` terms, so up to three units of 4,096 cycles of aggregation estimate can stand ahead of a newcomer (by reasoning, not tested).
* INT8 layers whose weight matrix needs more than one weight-buffer half run far below the combination rate alone, because the matrix is streamed again for every group of 32 vertices: 1,024 to 1,024 with 256 vertices took 394,193 cycles against 131,072 of combination at the specified rate, and 512 to 1,024 with 64 vertices 38,787 against 16,384 (a probe outside the project's tests, which checked the outputs against the model). The interface specification gives the combination rate only while combination is the slowest stage, so this is not a missed target, and no product test measures it.
* ``top_rowahead.test_eight_contexts_one_shape`` saw row passes of at most two contexts open at once, because the scheduler dispatches few units ahead per context. It checks exact completion of all eight and requires only two.
