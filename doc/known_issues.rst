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
   * - ``top_targets.test_fairness_share``
     - The target is 5% of each weight share over 40,000 cycles and the worst measured error is 7.5%, for a weight-1 context. At ``WU_CAP`` 64 a weight-1 context gets about 22 work units in the window, so one work unit is 4.4% of its share. The unit bench's ``unit_cmd.test_fairness``, which counts dispatched edges directly, measures 2.63%.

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
   * - Layout of the whole block
     - ``make pnr`` is not set up and fails with a message that says so. ``make synth`` synthesizes and times the whole block, and it fails on the negative slack listed above.

Weaknesses
----------

* ``make synth`` counts 632,755 flip-flops in the block, 180,785 of them in bw_agg and 277,677 in bw_comb. In bw_agg, 98,304 are the row arrays ``u_acc`` (16 copies of 8 by 512 bits) and ``u_partial`` (16 copies of 4 by 512 bits), which the RAM wrapper keeps in flip-flops because none exceeds 4,096 bits. They take about 28,700 um² of flip-flops before their multiplexers. On the platform's 128 by 64 register files they would fit in 12 macros (3,300 um²) only if the 16 cores shared deeper arrays, which the one read and one write port of a macro rules out while every core reaches its rows each cycle. As 8-row and 4-row arrays they would need 256 macros (70,400 um²), more than the flip-flops. In bw_comb, 131,072 are the accumulators and results of the processing elements, which are not RAM.
* A Verilator model of the whole block took 22 minutes to build while the shared 8-core host ran at a load of about 18, and under 4 minutes at a load of about 3. CI coverage leaves out ``top_stress``, ``top_features`` and ``top_targets`` for that reason, and ``make coverage`` runs them.
* Verilator reports a combinational loop (UNOPTFLAT) through ``release_now`` in ``bw_comb_input``, because its second bit reads the first. It only slows the model. Two separate wires for the two bits would remove it.
* The scheduler's in-flight limit counts aggregation estimates only, so an aggressor whose work units are bound by combination is not limited, and the victim test passes with a margin of 8% (2.02 against 2.2).
* The column pass of bw_edge does not overlap the previous work unit, and bw_edge takes about 1.5 cycles per term.
* A hub piece of BF16 with one destination runs the float lanes at a third of their rate, a stated limit.
* The wait-bound proof of the scheduler leaves out debt, retire corrections, kills and layer ends. The window proof of bw_mpu is bounded at depth 8, for one lane and for the unit.
* Mutants m12 and m29 are waived as believed equivalent without a proof.
* The timing of ``make synth`` is taken before layout. Hold is not timed there, so the minimum input and output delays of ``syn/bw_gnn.sdc`` are not yet checked, and the reset is left untimed until a buffer tree is built for it.
* The memory ports use AXI ID 0 for every write burst, so write responses return in issue order.
* A read accepted just before its context is killed still goes out on the port, and only its beats are dropped.
* After a kill, a requester must still send every data beat of a burst that was already accepted.
* bw_host keeps one completion record in flight per context with four more queued; a fifth queued completion of one context would be lost.
* No window that wraps past the top of the 48-bit address space is detected.
* The protocol models of bw_rob leave out writes, addresses, data, reset and R backpressure, and the pipeline model uses two tags.
