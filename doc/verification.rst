Butwal-GNN verification
=======================

The design is checked at three levels. Each hard unit has a cocotb testbench of its own in ``dv/units``, the whole block has top-level benches in ``dv/top``, and the bound SystemVerilog checkers in ``dv/checkers`` run in every bench that compiles them. Expected values come from the transaction-level model in ``dv/model`` or from an independent computation in the test, never from the RTL. On top of the tests, ``make coverage`` measures line and branch coverage, ``make formal`` runs the SymbiYosys proofs in ``formal/``, and ``make mutants`` plants one-line faults in copies of the RTL to check that the tests catch them.

Running the checks
------------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Pass rule
   * - ``make test``
     - every bench of ``dv/benches.mk`` once, those in ``VERILATOR_BENCHES`` (the unit benches that coverage counts, and their parts) under Verilator and the others on the simulator
     - every test passes, except those in a bench's ``_KNOWN_FAIL``
   * - ``make test-simulator``
     - the benches in ``VERILATOR_BENCHES`` on the simulator, outside CI
     - as for ``make test``
   * - ``make coverage``
     - the unit benches in ``COVERAGE_UNIT_BENCHES`` and the top-level benches in ``COVERAGE_TOP_BENCHES`` under Verilator with ``--coverage-line``, merged with ``verilator_coverage``
     - every bench writes coverage data, and a unit below 90% is reported but fails the target only with ``COVERAGE_STRICT=1``
   * - ``make formal``
     - every task of every ``formal/*.sby``, three at a time (two in CI), each within ``FORMAL_TIMEOUT`` (1,800 s)
     - every task ends in PASS
   * - ``make mutants``
     - the rows of ``dv/mutants/mutants.tsv``, three at a time, or those of the units in ``UNITS``
     - every mutant is killed, shown equivalent or waived, with at most two waivers

You run one bench with ``make bench-NAME`` or ``make verilator-NAME``. A unit's share of the mutants runs with, for example, ``make mutants UNITS="agg pipe"``.

Results and known failures
--------------------------

``dv/results.py`` reads the ``results.xml`` and the exit status of every bench. A cocotb test that fails leaves the simulator with status 0, so the results file decides, and a bench with no results or no tests fails. The simulator exits with status 1 when a bound assertion fires. Each assertion report is charged to the test that was running at its time, and that test fails even if its own checks passed. Status 1 is accepted only when every report falls inside a test. A known failure therefore never hides a second fault of the same bench: an assertion in any other test fails that test, and any other non-zero status fails the bench.

A test listed in ``_KNOWN_FAIL`` that passes fails the run with ``listed as a known issue but passed: BENCH.TEST; remove it from _KNOWN_FAIL``. A listed test that did not run fails the run too. Under Verilator, cocotb's own results check is replaced by a check that the results file exists, so the status reports only a build or run fault and the tests are counted the same way on both simulators.

Unit benches
------------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bench
     - Top
     - What it checks
   * - ``unit_host``
     - ``bw_host``
     - Reset values, the first cycle after reset, global registers and the work-unit cap clamp, the stored minimum ``QUANTUM`` and read depth, random configuration traffic against a register model, doorbells and the ring-tail fault, fault priority and random fault storms, abort, quiesce and reopen, W1C interrupts, completion records, a completion error and a killed context's completion, zero ring and queue sizes, and a final test that no bound assertion fired
   * - ``unit_mpu``
     - ``bw_mpu``
     - Requests inside their windows pass with address, QoS and StreamID, failing requests are consumed and reported, requests of killed contexts are dropped, full rate of reads and of writes on every lane, and reset in traffic
   * - ``unit_marb``
     - ``bw_marb``
     - Random reads on five lanes and bursts on two, port masks, the aging bound under a saturated port, read reservations with refunds and the read-rate bound at the ports, held unreserved reads, write debt without held bursts, the write age past 65,535 cycles, kills, and reset in traffic
   * - ``unit_rob``
     - ``bw_rob``
     - Random ID interleaving with latency and backpressure, SLVERR and DECERR faults, fault storms, kills of reads, output bursts and completion records, idle across a kill, a full slot table, full R-channel rate with a fixed 170-cycle memory, one-beat read rate, and reset in traffic
   * - ``unit_cmd``
     - ``bw_cmd``
     - Reset state, descriptor validation with the first failing code and its address, reserved word 2 bits, chained pairs, the ring head through kills, closes and descriptor faults until the reopen, work units and intervals of random layers against the model, the colptr fault, kills, the weighted share and wait bound of eight backlogged contexts, charge correction at retire, write debt, the combination limit, the sampled cap, the chained descriptor, read reservation with refunds and the read-rate bound on the bench's bucket model, and kills with reservations in flight
   * - ``unit_edge``
     - ``bw_edge``
     - Window sliding and shrinking, a whole INT8 layer at flen 128 and 500, vertices and shards without edges, deduplication, hub pieces, the ROW_RANGE, ROW_ORDER and SLICE faults, kills in flight, a wide sparse graph, reset in traffic, sampled layers, the row pass on resident rows and the clear of its claims, and cycles per term (reported)
   * - ``unit_gather``
     - ``bw_gather``
     - Row reuse within an interval, slot pins and row lengths across beats, isolation of contexts with the same rows, no reuse across intervals, kills, reset in traffic, four-edge transfers and beats of up to four rows, output rate (reported) and the read rate on resident rows against its stated floor
   * - ``agg``
     - ``bw_agg`` and ``bw_pipe``
     - INT8 SUM_COEF at flen 128, 500 and 602, SUM with a self weight, MEAN with term counts, MAX and MIN, saturation after every term, beats of four and two folded terms across both saturation bounds, hub pieces in the carry slot, kills and reset in traffic, both halves in order, BF16 sums, MEAN and MAX with special values, terms per cycle on dense and sparse work units against stated floors, and random layers
   * - ``agg_float``
     - ``bw_agg_float``
     - BF16 products, sums, MAX and MIN of random and special operands, one per cycle
   * - ``pipe``
     - ``bw_pipe``
     - Masked writes and partial reads at every granule alignment, write-to-read order, hand-off order of the two halves, kills in every half state, reset with both halves in use, and hidden rows of a chained layer beside a full half of aggregated rows
   * - ``pipe_refusal``
     - ``bw_pipe``
     - Reads and writes by a context that does not own the half, and rows of a killed owner seen by the next owner (without the checker, which would flag these accesses)
   * - ``comb_unit``
     - ``bw_comb``
     - One small interval, odd input and output lengths, full-size GCN shapes, MEAN, weight preload and reuse, matrices streamed pass by pass, kills, reset in traffic, and random shapes against NumPy products
   * - ``comb_split``
     - ``bw_comb``
     - Split mode: two contexts on the two pairs at once, a change from joined to split and back, a streamed matrix beside another context, weight preload while both pairs run, and the rate of each pair, against NumPy products
   * - ``comb_bf16``
     - ``bw_comb``
     - BF16 layers of many shapes, streamed BF16 matrices, BF16 MEAN with NaN, infinities, signed zeros and subnormals, INT8 and BF16 intervals in turn, a BF16 kill, and the INT8 and BF16 combination rates, against the model's binary32 functions
   * - ``comb_chain``
     - ``bw_comb``
     - Chained layers in INT8 and BF16: the second pass over the hidden rows with the chained descriptor, weight reuse for both descriptors, a late hidden-row report, and kills while waiting and during the second pass
   * - ``post_unit``
     - ``bw_post``
     - Packed INT8 and BF16 rows of odd lengths, rows of 1,023 and 1,024 bytes, BF16 specials, kills at every cycle of a burst and during hidden writes, interleaving and debt, reset in traffic, SUM, MEAN and MAX readout in both formats, hidden rows of chained layers, interleaved intervals, a context in write debt, random layers, and the drain rate of complete groups whose data may follow its request only five cycles later
   * - ``leaf_*``
     - wrappers
     - FIFOs in flops and in RAM, the skid buffer, the single-port and 1R1W RAMs on behavioral arrays and on the macro models, and the clock gate

Top-level tests
---------------

Every top-level test compares the whole feat_out window of each context byte for byte with the model, checks every port request against the windows of the context whose StreamID it carries, checks the AXI rules seen at the ports, and compares the status registers with the model at the end. The tests are described in ``dv/README.rst``. The table below gives the bench of each group and what the group must show.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bench
     - Tests and what they must show
   * - ``top``
     - ``test_registers``, ``test_gcn_int8``, ``test_two_contexts``, ``test_random_latency``, ``test_dependent_layers``, ``test_mean_empty_vertex``, ``test_hub_small_wu_cap``, ``test_flen_1_and_1024``, ``test_reset_mid_traffic``, ``test_abort`` and one test per fault code. Layers are bit-exact, a fault or abort touches only its own context, and a faulted or aborted context quiesces within 1,500 cycles.
   * - ``top_random``
     - ``test_gcn_int8_random_start``: one layer is bit-exact after a random two-state start.
   * - ``top_targets``
     - ``test_fairness_share``, ``test_port_utilization`` and ``test_victim_slowdown`` measure the three throughput targets of the requirements. The fairness test counts dispatched edges on the dispatch handshake of bw_cmd (``m_wu_valid``, ``m_wu_ready``, ``NUM_EDGE`` and ``CTX`` of ``m_wu_info``) and checks every context's longest wait between two dispatches against the specification's wait bound. ``test_port_utilization_flen_16`` takes the same measure at 16 features and only reports it, with the layer checked against the model.
   * - ``top_isolation``
     - ``test_victim_wide_aggressor``, ``test_victim_read_throttled`` and ``test_victim_write_throttled`` time a victim of equal weight (400 vertices of degree 8, 128 to 64) alone and next to an aggressor, within 2.2 times its solo time. The read-throttled test also checks that the aggressor's read beats in every span of ``T`` cycles stay within depth plus rate times ``T`` / 16. ``test_back_to_back_slow_records`` runs twelve single-unit layers on one context whose completion records are slowed by 6,000 cycles while another context runs. ``test_abort_waiting_on_bucket`` and ``test_abort_holding_output_buffer`` abort a throttled context, check that it quiesces within 1,500 cycles, that the other context completes, and that the reopened context runs a layer. ``test_window_wraps_top`` checks that a window passing the top of the 48-bit space is refused and never reaches a port, and ``test_window_ends_at_top`` runs a layer in a window that ends exactly there. The bench part ``top_isolation_c`` times the victim next to the aggressors that the half count of the scheduler meets: a dense aggressor whose units hit, reported hub pieces and one-term runs.
   * - ``top_features``
     - BF16 layers (``test_bf16_gcn``, ``test_bf16_max_specials``), GIN chains in both formats (``test_gin_chain``, ``test_gin_chain_bf16``), readout SUM, MEAN and MAX in both formats over a batch of small graphs (``test_readout_sum``, ``test_readout_mean_max``, ``test_readout_bf16``), sampled layers in both formats with empty slots (``test_sampled_mean``, ``test_sampled_bf16``) and one whose ``samples + 1`` exceeds ``WU_CAP`` (``test_sampled_over_cap``), split combination (``test_split_two_contexts``, ``test_split_join_switch``) and ``test_random_feature_mix``. Every test that runs one context also traces every write beat at the ports, and each expected output byte must be written exactly once and no other byte at all, so a hidden row of a chain that reaches memory fails the test. The split tests watch the tile beats of ``u_comb`` and must see intervals of two contexts interleaved.
   * - ``top_corners``
     - One test per corner case of the requirements, each with the write trace on every context that completes: ``test_mean_no_in_edges`` (INT8 and BF16), ``test_window_shrinks_to_empty`` (no feature read of a row without an edge, checked on the port trace), ``test_hub_10000_edges`` (default ``WU_CAP``), ``test_fault_last_gather_in_combination`` (the error beat must return while the other context has tile beats in flight), ``test_flen_500_602_int8`` and ``_bf16``, ``test_bf16_nan_inf_max`` (values passed straight to the outputs, with a MAX readout) and ``test_int8_mean_2048_in_edges`` (the second review's case 2).
   * - ``top_stress``
     - ``test_random_mix``, ``test_ring_wrap``, ``test_reopen_new_rows``, ``test_quiesce_then_reset`` and ``test_port_and_bank_masks``.
   * - ``top_split``
     - Two contexts in combination at once, each posted once the other has tile beats. ``test_split_two_shapes`` (128 to 64 beside 500 to 128) and ``test_split_int8_bf16`` check both outputs against the model, and the first must see the two contexts' tile beats interleaved. The BF16 test only reports the overlap, because the interface specification does not say whether a BF16 interval shares the array. ``test_split_abort_one`` aborts one context while both have tile beats, requires the quiesce within 1,500 cycles, the other context's outputs and completion records, and a correct layer on the reopened context. ``test_split_abort_waiting_interval`` aborts a context whose aggregated interval waits while another context's long interval is in combination, with the same checks. ``test_split_fault_row_range`` and ``test_split_fault_slverr`` fault a context in the layer after one that was combined beside the other context, while that context is still in combination. ``test_split_reset`` resets the block and the memory once the two contexts' tile beats interleave, reads ``ID`` in the first cycle after reset, checks every reset value and runs a layer on each context. ``test_split_gin_beside_gcn`` and ``_bf16`` run a GIN chain beside a plain layer, and only the INT8 test requires the overlap. ``test_split_random_mix`` runs random layers on two to four contexts with an abort and requires at least two switches between intervals combined alone and beside another context's. Its first context runs one layer alone, then an INT8 layer posted once the large layer of the aborted context is in combination, and a last layer alone after every other layer has completed. The abort comes once that INT8 layer has been combined beside the large one, and the other contexts' layers are posted at random delays meanwhile. ``test_victim_two_aggressors`` times a victim with half the weight next to a wide and a write-throttled aggressor at once, within 2.2 times its solo time.
   * - ``top_aggpath``
     - Short runs, sparse work units and the cost of sharing the array. ``test_short_runs_int8`` runs INT8 flen_in 16, 64, 100 and 128 under SUM, SUM_COEF with self loops, MEAN and MAX on four contexts at once, with 192 vertices per layer, most of in-degree 1 to 3 from rows drawn over the whole layer, and ``WU_CAP`` and ``QUANTUM`` at 256. ``test_short_runs_bf16`` runs the same four aggregations at BF16 flen_in 64 and 128. ``test_short_runs_windows`` draws the sources of INT8 layers at flen_in 16 and 100 over 2.25 times the window height of their row length. ``test_sparse_hub_two_contexts`` interleaves two contexts, each with 1,024 destinations of in-degree 4 over 8,192 rows and a hub of 2,500 in-edges cut into three work units, with the feat_in window cut to the rows, and checks each context's reads on the port trace. ``test_write_throttled_interval`` runs the design review's case S2 and requires the victim within 2.2 times its solo time. ``test_mode_change_cost`` (case S5) and ``test_split_two_pass_matrix`` (case S6) require the two contexts' tile beats to interleave and report combination cycles per vertex, for which the interface specification gives no limit. The figure is the span from the layer's first to its last tile beat over its vertices, scaled by beats / (beats - 32) because the first tile computes before its first beat. Every test also checks the write trace of every context.
   * - ``top_rowahead``
     - ``test_abort_rows_ahead`` and ``test_fault_rows_ahead`` kill a context with rows of its next interval in flight while another context runs. ``test_abort_behind_queued_rows`` and ``test_abort_behind_rows_500`` abort a context whose rows wait behind another context's rows. ``test_kill_half_reuse`` and ``test_kill_half_reuse_500`` abort a short layer four times at the end of its interval while two other contexts take the freed half. Each kill must quiesce within 1,500 cycles, stay quiesced at four more readings, take its reopen, and leave the other contexts' outputs and a later layer of its own over rewritten rows exact. ``test_flen_500_wrap`` runs work units whose windows wrap onto the slots of earlier windows, ``test_geometry_change_next_interval`` changes the slot geometry with the next interval in flight, and ``test_reset_rows_in_flight`` resets the block and memory with rows in flight. ``test_abort_passes_open``, ``test_fault_passes_open`` (an SLVERR on every feature row) and ``test_reset_passes_open`` act on a context while three of its row passes are open (dispatched work units that have not reported their row pass on ``m_rows_*`` of bw_edge), ``test_kill_beside_other_pass`` aborts a context while another context's row pass is open beside its own, and ``test_row_range_in_row_pass`` puts a row index at ``nv`` in a later work unit. ``test_two_unit_500_wrap`` (two contexts, flen_in 500 layers of two work units whose sources wrap the slots) and ``test_eight_contexts_one_shape`` (eight contexts of one layer shape) must complete exactly. ``test_rows_of_other_context_ahead`` posts a context while another's row passes of missing rows run and bounds its first feature read after its dispatch by the rows dispatched ahead of it. ``test_keep_other_half`` runs a layer of 2,048 rows, whose later work units do not send rows again, beside another context's layer of 4,096 rows whose second window maps onto the same slots, and fails without the keep rule of bw_gather.
   * - ``top_ports``
     - ``test_class_order_after_stall`` stalls one memory port with ``AGING`` out of reach and checks that the requests it held leave in class order, batch by batch. ``test_port_and_bank_remap`` checks the port of every request under changed masks and a mask written in mid-layer. ``test_read_bucket`` and ``test_write_bucket`` measure token-bucket rates at the ports against the bucket. ``test_flen_out_1000`` and ``test_flen_500_then_128`` run rows of 1,000 output bytes with the write trace and a context whose dependent layers change the input-buffer geometry. ``test_class_order_full_queue`` stalls port 0 for 400 cycles whenever its recent reads carried edge, feature and weight reads, then opens it for one cycle in every 17, and checks that the reads pending at each release leave within two batches in class order and that consecutive reads of one class rotate over the banks. ``test_aging_reads_before_writes`` does the same with ``AGING`` at 8 in every second stall, where no write may be taken between reads. ``test_throttled_reads_beside_unlimited`` times an unlimited context's layer beside a context read-limited to 1 beat per 16 cycles (design review, case S3) against 2.2 times its solo time. ``test_reset_then_first_cycle_write`` resets block and memory with reads and write bursts outstanding, offers a register write as reset ends and runs a layer at once. At every release the order checks set aside the requests that the specification lets stand already chosen (the read and burst offered, three more reads and two more bursts), and ``test_class_order_after_stall`` fails with the class order reversed in the testbench. ``test_bank_rotation_across_batches`` checks the rotation across batches, ``test_read_held_beside_write`` the bursts that AW may take while a read is held on AR, ``test_read_limited_turn_beside_unlimited`` and ``test_throttled_reads_beside_unlimited`` an unlimited context within 2.2 times its solo time beside a read-limited one, and ``top_split.test_readout_negative_zero`` the start of a BF16 readout sum.
   * - ``top_held_faults``
     - Faults found for the second layer of context 1 while its first layer runs, beside a layer of context 2. ``test_held_desc_align`` (a misaligned colptr pointer), ``test_held_colptr`` (a decreasing colptr entry), ``test_held_window_colptr`` and ``test_held_window_weights`` (a colptr or weight pointer past its window), and ``test_held_slverr_descriptor``, ``_colptr`` and ``_weights`` (SLVERR on the fetch of the descriptor, on every colptr read or on the weight and bias reads) each require the first layer's outputs and completion record exact, ``DONE_COUNT`` at 1, then the second layer's own code and address with ``IRQ.PENDING`` and ``irq``, and the quiesce within 1,500 cycles of the last poll that read no fault. A fault that shows while ``DONE_COUNT`` is still 0 fails the test, and a descriptor or colptr fault, which the block finds while the first layer runs, must show at the first poll after the count reaches 1, as must a weight read error seen at the ports before the count. The two weight tests answer the first layer's completion record 2,000 cycles late, so that the second layer can start and read its weights while the record is pending. Ring entry 0 is placed in the upper half of a 128-byte block, so that no read of the second descriptor also returns the first. ``test_held_first_fault_kept`` (the second and third layers both fail validation) and ``test_held_earlier_layer_wins`` (a COLPTR fault of the second layer beside a validation fault of the third) require the fault of the earliest layer that faulted. ``test_abort_while_held``, ``test_quiesce_while_held``, ``test_disable_while_held`` and ``test_reset_while_held`` hold a ``DESC_RSV`` of the second layer behind a long first layer and check that the context reads open with no fault, no ``IRQ.PENDING`` and no ``QSTATUS`` bit. They then abort it or set ``QUIESCE`` (``ABORT`` with address 0 is recorded, on both contexts under ``QUIESCE``), clear ``CTRL.ENABLE`` (no code is recorded) or reset the block (every context register at its reset value), and the held fault must not show 3,000 cycles later. ``test_reopen_after_held`` reopens the context after a held ``DESC_CHAIN`` has shown. In each of the last five the next tenant of the context runs a layer exactly with no fault, and every write trace holds each expected byte exactly once and no byte of a layer that did not complete, except the rows that a faulted layer may leave.
   * - ``top_split_bf16``
     - BF16 intervals in split combination. ``QUANTUM`` is 8,192, so each layer is one interval, and the second context is posted once the first has tile beats. ``test_bf16_beside_int8`` (BF16 first), ``test_int8_then_bf16`` (INT8 first) and ``test_two_bf16`` require both layers exact and the two intervals combined split. The interface specification gives no sign of split mode at the ports other than timing, so each test requires the output bursts of both contexts to interleave (at least 4 bursts of each inside the span where both write, and 2 changes of context, so that each context wrote between two bursts of the other). It also reads the tile beats of ``u_comb`` and requires every run of beats of either context inside the span where both have beats to be at most 16 beats long, the rows of one pair of modules, where a joined tile gives 32. A design that gives whole joined tiles to the two sides in turn can interleave the output bursts without split mode, which only the run lengths tell apart. ``test_join_split_switch`` runs two BF16 layers of one context, posts an INT8 layer of another beside them and requires BF16 tile beats before and after the INT8 interval. ``test_abort_bf16_side`` aborts the first of two BF16 contexts once the second has 16 tile beats, and requires the quiesce within 1,500 cycles, the other layer exact and a fresh layer exact on the reopened context. ``test_bf16_max_specials_split`` runs a BF16 MAX layer with NaN (one of them negative and not canonical), infinities and -0 in its features and a MAX readout beside an INT8 layer, and checks first that the model's outputs hold the canonical NaN and both infinities.
   * - ``top_long``
     - A full-size citation graph, more random mixes and ``test_port_utilization_flen_500`` (the utilization measure at 500 features, reported), run by hand with ``make bench-top_long`` and not part of ``make test``.

Cover points
------------

The cover points are the corner cases that the requirements name. Each is reached by a directed test, and the test's own checks decide whether it was handled correctly. No SystemVerilog cover property is counted in simulation yet.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Test that reaches it
   * - A vertex with no in-edges under MEAN
     - ``agg.test_mean_counts``, ``comb_unit.test_mean``, ``top.test_mean_empty_vertex``, ``top_corners.test_mean_no_in_edges``
   * - A shard whose window shrinks to empty and issues no reads
     - ``unit_edge.test_sliding_windows``, ``unit_edge.test_empty_and_dedup``, ``top_corners.test_window_shrinks_to_empty``
   * - A hub whose edges span many work units
     - ``unit_edge.test_hub_pieces``, ``agg.test_hub_pieces``, ``top.test_hub_small_wu_cap``, ``top_corners.test_hub_10000_edges``
   * - A fault on the last gather of an interval while another context is in combination
     - ``top_corners.test_fault_last_gather_in_combination``
   * - Feature lengths of 500 and 602
     - ``agg.test_sum_coef_500``, ``agg.test_flen_602``, ``unit_edge.test_gcn_layer``, ``top.test_gcn_int8``, ``top_features.test_gin_chain``, ``top_corners.test_flen_500_602_int8`` and ``_bf16``
   * - BF16 NaN and infinity under MAX
     - ``agg.test_bf16_max_special``, ``agg_float.test_lane_random``, ``top_features.test_bf16_max_specials``, ``top_corners.test_bf16_nan_inf_max``, ``top_split_bf16.test_bf16_max_specials_split``
   * - INT8 MEAN over 2,048 in-edges of value 100
     - ``top_corners.test_int8_mean_2048_in_edges``
   * - Two contexts in combination at once, and a switch between joined and split
     - ``top_features.test_split_two_contexts``, ``top_features.test_split_join_switch``, ``comb_split.test_split_two_contexts``, ``comb_split.test_split_join_switch``, every test of ``top_split`` but ``test_victim_two_aggressors``, every test of ``top_split_bf16``
   * - Every read slot in use
     - ``unit_rob.test_full_table``
   * - A read accepted in the cycle before its context is killed
     - ``unit_rob.test_idle_before_kill``
   * - A reset in mid-traffic and an access in the first cycle after it
     - the ``test_reset*`` tests of every unit bench, ``top.test_reset_mid_traffic``

Code coverage
-------------

``make coverage`` runs the unit benches and the top-level benches under Verilator with ``--coverage-line``, merges the data with ``verilator_coverage --write`` and writes annotated sources to ``build/coverage/annotated``. ``dv/coverage.py`` then sums the points of each unit's files (``rtl/bw_UNIT*.v``) over every instance of their modules. A line counts as covered when every Verilator point attached to it was hit at least once. A branch is one arm of an ``if``, a ``case`` item or a ``?:`` select. Note that Verilator puts line points on procedural statements only, so a continuous assignment is counted only through the arms of its ``?:`` selects. Exclusions go in ``dv/coverage_exclusions.tsv``, one line range per row with its reason, and there are none.

The figures below were measured by ``make coverage`` over the 11 unit benches and the five top-level benches together (``top_random``, ``top``, ``top_stress``, ``top_features`` and ``top_targets``). The target is 90% of lines and of branches for every unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - ``bw_host``
     - 278 of 278
     - 100%
     - 92 of 92
     - 100%
   * - ``bw_mpu``
     - 74 of 74
     - 100%
     - 28 of 28
     - 100%
   * - ``bw_marb``
     - 246 of 246
     - 100%
     - 78 of 78
     - 100%
   * - ``bw_rob``
     - 164 of 164
     - 100%
     - 78 of 78
     - 100%
   * - ``bw_cmd``
     - 594 of 606
     - 98.0%
     - 179 of 188
     - 95.2%
   * - ``bw_edge``
     - 601 of 615
     - 97.7%
     - 211 of 218
     - 96.8%
   * - ``bw_gather``
     - 213 of 215
     - 99.1%
     - 86 of 86
     - 100%
   * - ``bw_agg``
     - 405 of 407
     - 99.5%
     - 166 of 168
     - 98.8%
   * - ``bw_pipe``
     - 134 of 134
     - 100%
     - 50 of 50
     - 100%
   * - ``bw_comb``
     - 586 of 604
     - 97.0%
     - 224 of 226
     - 99.1%
   * - ``bw_post``
     - 457 of 470
     - 97.2%
     - 153 of 156
     - 98.1%

Every unit meets the target on this measure. The top-level benches alone also reach 90% in every unit, from 93.5% of the branches of bw_agg and 94.1% of those of bw_cmd upward, and they add only the last line and branch of bw_host to what the unit benches reach. The measure is weaker than it looks for three reasons. Continuous assignments carry no line points. A combinational ``always`` block counts as hit when it is evaluated, whatever its result. A file that no bench compiles, such as a module not yet connected, has no points and does not appear in the figures. All 142 tests of the 16 benches that ran passed under Verilator in that run, besides the five known failures of ``top_features`` and ``top_targets``. The unit benches run two at a time while the top-level benches run one after another on one shared model, and the whole run took 44 minutes on the shared 8-core host, 29 of them for the build of the shared model and ``top_random`` on it.

Formal proofs
-------------

``make formal`` runs every task of every ``formal/*.sby`` from ``formal/``. Yosys reads the RTL and the harnesses through ``read_slang``, and the properties are immediate assertions or a clocked ``assert property`` of one expression. The results below were measured by ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 20 16 30

   * - Task
     - Engine
     - Kind
     - Result
     - What it shows
   * - ``bw_cmd_sched`` ``bmc``
     - smtbmc yices
     - bounded, 10 steps
     - pass (3 min of solver time, 5 min on a loaded machine; again on the design as it stands)
     - the scheduler's wait bound in charge, four contexts at small sizes, with kills, layer ends and barriers, read-limited and write-limited contexts, free read reservation inputs and retire corrections
   * - ``bw_cmd_sched`` ``prove``
     - smtbmc yices
     - induction of depth 2
     - pass (7 s, ``make proof-bw_cmd_sched.prove``)
     - the same properties for every trace, without kills, layer ends, reservation, progress, row passes and retire corrections
   * - ``bw_cmd_sched`` ``reach``
     - smtbmc yices
     - cover, 12 steps
     - pass (68 s on a loaded machine, ``make proof-bw_cmd_sched.reach``)
     - in the configuration of ``prove``, a context waits while the others dispatch 4 cycles of charge, and one context alone dispatches 3 while another waits
   * - ``bw_mpu`` ``lane``
     - smtbmc bitwuzla
     - bounded, 8 steps (10 steps passed in 17 min outside CI)
     - pass (about 7 min)
     - one lane: window check, kill, hold, nothing created, QoS and StreamID
   * - ``bw_mpu`` ``unit``
     - smtbmc bitwuzla
     - bounded, 8 steps
     - pass (1 min)
     - whole unit: fault code, live-context faults, kill, hold, data after burst, reset
   * - ``bw_rob`` ``table``
     - smtbmc yices
     - induction of depth 8
     - pass (2 s)
     - slot table and count invariants for any memory behavior, 2 IDs of 2 slots
   * - ``bw_rob`` ``route``
     - abc bmc3
     - bounded, 15 steps
     - pass (1 min)
     - routing of every beat, port rules, write responses and faults
   * - ``bw_rob`` ``reach``
     - smtbmc yices
     - cover, 12 steps
     - pass (3 s)
     - a reused slot routes a second beat, a killed beat is dropped, a read error faults

The bounded tasks say nothing beyond their depth. The proofs run at the reduced sizes that their harnesses state, and the unit documents give what each harness leaves out.

Both scheduler tasks run ``bw_cmd_sched`` with four contexts of weights 1, 2, 1 and 1, a quantum of 2, charges of 1 or 2 and an in-flight floor (``LOOKAHEAD``) of 3. The ``prove`` task closes by induction because its harness asserts, besides the properties, the invariants that make them inductive in that configuration: the credit and working deficit of the turn (at least 1 while a turn can dispatch, never above its credit), the pointer one past the turn, the charge of the queue head held since the cycle before a load, the charge in flight of each context (one to ``CMAX`` per work unit, at most ``CMAX`` below the limit while its interval is open) and, for each waiting context, the charge each other context dispatched while it waited. That charge is at most the rest of one turn, and only contexts that the pointer has passed since the wait began have any. These invariants are proved with the properties in the same task. They hold only without kills and corrections, so the ``bmc`` task does not assert them. Before they were added, the same task ran PDR (``abc pdr``) and took 13 minutes on a loaded machine, or did not finish within the 30-minute limit of ``make formal``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults, 15 in control logic and 15 in the datapath, drawn by ``dv/mutants/draw.py`` with ``shuf`` and the committed random source ``dv/mutants/random.bin``. The script lists every statement line of the units' RTL to which an operator of its fixed list applies, classes a line as control when it is an ``if`` condition or drives a valid, ready, state, count, pointer, kill, fault or similar flag, and picks each line's operator from its name and text. It leaves out reset branches and conditions on the reset alone, and takes at most three lines per unit. The table was committed before any run. A row leaves it only if it does not build or its line is gone, and a later draw only adds rows. The test column was set by hand to the test expected to catch each row.

A later draw runs the same script on the table as committed, after the rows that left it are removed. The script keeps every row, counts the rows of each class and unit, and walks the shuffled candidates from the top until both classes hold 15 rows again, skipping lines already in the table. It reads the RTL of the commit that adds its rows, so you can repeat a draw by checking out that commit, deleting the rows it added and running ``dv/mutants/draw.py``. New rows take ids above every id ever given, so an id is never used for two faults.

.. list-table::
   :header-rows: 1

   * - Draw
     - Rows added
     - Why
   * - first
     - m01 to m30
     - the initial table
   * - second
     - m31
     - m19 left when the change to the gather row product removed its line
   * - third
     - m32 (``bw_edge_scan``), m33 (``bw_agg``, now in ``bw_agg_stages``), m34 (``bw_host``)
     - m13, m15 and m31 left when the redesign of ``bw_edge`` and ``bw_gather`` removed their lines
   * - fourth
     - m35 (``bw_agg_stages``)
     - m09 left when the BF16 adder's alignment in ``bw_agg_float`` was rewritten to align both operands
   * - row pass
     - m37 to m42 (``bw_edge_rows`` and the turn pointer of ``bw_edge``), three in control logic and three in the datapath
     - drawn on the lines of the row pass only, with ``dv/mutants/draw.py --new rtl/bw_edge_rows.v:1-480 rtl/bw_edge.v:470-500 --count 6``, because the main draw's classes were full

For the third draw the candidate list (5,851 lines) had outgrown the 8 KiB random source, and ``shuf`` stopped at its end. Another 24 KiB from ``/dev/urandom`` were appended to ``dv/mutants/random.bin``. ``shuf`` reads the source from its start, so the second draw, repeated from its own commit with the longer file, gives m31 again, and the third draw, repeated from its commit, gives m32 to m34. The first draw was not repeated, because the script of its commit no longer fills both classes from that commit's RTL.

``dv/mutants/run.py`` copies ``rtl/`` once and runs, on a clean copy of each bench, the tests that the selected rows name. It then plants each row in its own copy under ``build/mutants/ID`` and runs the row's test alone there, three at a time. A mutant is killed when its test, which passed on the clean copy, fails by its own check, by the cycle watchdog or by a bound assertion. A build error, a run without results and a wall-clock time-out are not kills. ``dv/mutants/waivers.tsv`` lists the survivors shown equivalent and the waived ones, at most two, each with its reason. ``make mutants`` fails on any survivor that is not listed there and on any row that could not be judged.

The results in the table's last column were recorded by ``dv/mutants/run.py --record`` (the same runner as ``make mutants``). The rows m12, m17, m27, m29 and m30 were run again after the tests below were added. The rows of the third draw were run alone with ``dv/mutants/run.py --ids m32 m33 m34 --jobs 2 --record``, and the other rows were not run again with them. m32 is killed by the cycle watchdog of ``unit_edge`` (400,000 cycles), m33 by rows that differ from the model in ``agg.test_random_layers``, and m34 by the doorbell context check of ``unit_host.test_doorbell``. m35 was run alone with ``dv/mutants/run.py --ids m35 --record`` and is killed by rows that differ from the model in ``agg.test_random_layers``. When bw_agg was split along its pipeline, m33 moved with its line into ``bw_agg_stages``, where the same text stands twice. The row names the copy that loads the same registers as the old line (``s1_slot_reg`` and ``s1_pair_kind_reg``).

The line of m04 left ``bw_post`` when its lanes were sized from the tile size, so m04 was retired and a further draw gave m36 (``bw_agg_lane``, killed by ``agg.test_random_layers``). The table holds 30 rows of the main draws, 15 in control logic and 15 in the datapath, and the six rows of the row pass. Those six and the other rows of bw_edge were run with ``dv/mutants/run.py --jobs 1 --units edge --record``, and all nine are killed. m42 keeps the turn of the row queue on a dropped unit whose rows never started, which only a kill during a fetch reaches, so its test was set to ``unit_edge.test_kill_in_flight`` after ``test_gcn_layer`` and ``test_kill_queued`` let it survive.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed
     - 27 (m01 to m03, m05 to m08, m10, m11, m14, m16 to m18, m20, m22 to m28, m30, m32 to m36), in the last recorded run of each row
   * - survived, shown equivalent
     - m21 (``emit_terms`` default, now in ``bw_cmd_plan_cut``), proved equal to the RTL by eqy with ``dv/mutants/m21.eqy`` on that module
   * - survived, believed equivalent
     - m12 (``bw_post``), m29 (``bw_cmd_plan``)

Every host test now fails if it runs past 20,000 cycles, so m27 is killed by that watchdog instead of reaching the wall-clock limit. ``test_write_debt`` checks that only the written context shows write debt, which m30 breaks by charging every burst of port 1 to context 0. m17 stops the write age at 65,534, which matters only under an ``AGING`` of 65,535. Bursts are no longer held by their bucket, so ``test_aging_limit`` stalls port 0 with a presented burst for more than 65,535 cycles and checks that the burst queued behind it goes ahead of fresh reads when the stall ends. ``dv/mutants/run.py --ids m17 m30`` ran both rows again against these tests, and both were killed.

m12 and m29 survive, and both are believed equivalent. In m12 the fold flag is never high when it is read. No beat enters the lanes while the readout writer is armed, and the six lane stages and three fold stages are empty long before its 40-cycle wait ends. In m29 the tail slot of a cleared context is read only while the context plans, and the first divider cycle of its next layer sets it to zero before it can plan. Neither argument is a proof. Both rows are waived in ``dv/mutants/waivers.tsv`` with these reasons, which uses the two waivers the requirements allow.

The runner runs each row against the test its row names. In five rows that test was not among the failing ones of an earlier whole-bench run (m04, m11, m13, m16 and m26), so those rows now name the first test that did fail.

Known gaps
----------

* The cover point "a fault on the last gather of an interval while another context is in combination" has no directed test.
* CI reads the coverage of the Verilator runs of ``make test``, which are the unit benches alone, and no SystemVerilog cover property is counted. The top-level benches add to it only in ``make coverage``, outside CI.
* The unit benches that coverage counts run under Verilator alone in CI. Their runs on the simulator, which is four-state and so also shows unknown values reaching a checked output, are in ``make test-simulator`` outside CI.
* The properties proved in ``formal/`` are not all also run as concurrent SVA in the simulator. The bound checkers hold their own versions, and whether each proof property has a simulated twin was not checked here.
* m12 and m29 are waived in ``dv/mutants/waivers.tsv`` as believed equivalent, with the argument for each, but no proof. They are the two waivers the requirements allow.
* No mutant row lies in the logic of the last redesign (the per-slot edge regions and kill items of ``bw_edge_queue``, ``bw_edge_run`` and ``bw_edge_scan``, ``bw_gather_pick``, ``bw_gather_beat`` and the owed-time limit of ``bw_cmd_sched``). Those lines were candidates in the third draw, but the draw is random and it stopped once both classes held 15 rows.
