# Butwal-GNN

Butwal-GNN is a multi-tenant graph neural network inference engine. One instance serves eight hardware contexts, each with its own descriptor ring, memory windows, StreamID, QoS, scheduling weight and interrupt line. A layer reads a graph in CSC form, aggregates neighbor feature rows in a 256-lane aggregation engine, multiplies the aggregated rows by the layer's weights in a 2,048-MAC INT8 systolic array, and applies bias, requantization and activation before the rows are written back. The RTL is Verilog-2005 for one clock at 425 MHz on ASAP7.

```
 s_axil ─► bw_host ◄─► bw_cmd ─────────────────────────────── work units
              │           │ rings, validation, planner, DRR
              │           ▼
              │        bw_edge ──► bw_gather ──► bw_agg ──► bw_pipe ──► bw_comb ──► bw_post
              │        CSC, windows  input buffer  16 x SIMD16  2 x 512 KB   4 x 16x32    bias, requant,
              │                                                             array        act, out buffer
              ▼
 every requester ──► bw_mpu ──► bw_marb ──► bw_rob (port 0) ──► m_axi0
   (windows, StreamID, QoS)   (priority,   bw_rob (port 1) ──► m_axi1
                               tokens)
```

## Features

| Feature | State |
| --- | --- |
| AXI4-Lite register map for eight contexts, doorbells, status, quiesce, interrupt lines, completion records, faults of a later layer held until the earlier layers have their records | built |
| Descriptor validation, work-unit planner with hub pieces, weighted DRR scheduler with an in-flight limit on the engine time still owed (a unit counted at half once its row pass has ended), retire correction beyond twice the estimate, layer barrier | built |
| Window checks in 64-byte granules, StreamID and QoS on every request | built |
| Priority batching with aging, read token buckets with reservation per work unit at dispatch, write buckets enforced at dispatch, port and bank selection | built |
| 128 reads in flight per port over 32 IDs, error faults, drain on kill | built |
| CSC windows with sliding and shrinking, source-row dedup, a single pass at four terms per cycle for work units whose rows fit one window, a row pass for those units at one rowidx beat per cycle that sends only the rows its interval has not sent, a row stream that runs ahead of the edge stream up to free input-buffer slots and pins, queued edges in one region per edge-buffer slot freed in one cycle on a kill | built; sort by source row, column-pass overlap and a row pass of windowed units not built |
| INT8 aggregation (SUM, SUM_COEF, MEAN, MAX, MIN), BF16 aggregation with up to three destination runs interleaved through a 32-entry reorder window | built; interleave across work units not built |
| 384 feature beats in flight, and up to four INT8 terms of one destination run per cycle on rows of up to 128 elements (two up to 256), from beats of up to four rows of a 16-bank input buffer taken across the transfers of one window, and beats that carry the short runs of two destinations, the second of which may go on into the next beat | built; beats of four destinations and an own running destination per half of the lanes not built |
| INT8 combination in the joined 32x64 array, bias, requantization, ReLU, readout | built |
| Sampled layers (GraphSage) | built |
| BF16 combination on the INT8 array at a quarter of the INT8 rate (2 x 2 clusters of processing elements sharing one binary32 adder), BF16 post processing and readout | built |
| Chained layers (GIN MLP): second combination pass over hidden rows kept in the aggregation buffer | built |
| Split array mode: two intervals of two contexts, INT8 or BF16 in any pairing, combined at once on two pairs of modules, each pair with its own weight half, format and tile stream; an interval keeps its half until its weights are resident | built |
| Completion queue that stalls its own context when full, windows past the top of the address space refused at open | built |

The known issues are listed in `doc/known_issues.rst`.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, descriptors, arithmetic, ordering, reset: everything needed to verify the block |
| `doc/microarchitecture.rst` | units and the interfaces between them |
| `doc/units/` | one page per unit as built |
| `doc/design_review.rst` | review findings, their fixes and the tests that cover them |
| `doc/known_issues.rst` | every failing test, missed target and missing feature |
| `dv/README.rst` | the testbench and its tests |
| `tools/README.rst` | which tool runs each step, and their versions |

## Building and testing

The test command is:

```
make -j$(nproc) lint test elab
```

`make lint` runs Verilator and slang on the shipped build (`rtl/bw_gnn.f`), on the same design with its RAMs on the platform macros (`syn/bw_gnn_macros.f`) and on the reduced sizes of the layout (`syn/bw_gnn_reduced.f`). `make test` runs the unit and top-level cocotb benches of CI, each once. The unit benches that coverage counts (`VERILATOR_BENCHES` in `dv/benches.mk`) run under Verilator with assertions on, random initial values and line coverage, and the other benches run on the simulator. `comb_unit` runs under Verilator on the reduced array of the layout, whose model builds in about a minute where that of the joined array took over 1,000 s, and `comb_bf16`, `comb_split` and `comb_chain` run the combination engine at full size. The longest benches are split into parts that run beside each other (`bench_part` and `verilator_part` in `dv/benches.mk`, such as `top_features_c` and `agg_b`), and the Verilator parts of a bench share one model. The slowest benches start first (`SLOW_BENCHES`). The target fails on any failed test, on a listed test that did not run, or on a bench that ran no test. `make elab` reads the whole design into synthesis and fails on any latch, combinational loop, undriven or multiply driven net. `make model` runs the protocol models (outside CI). `make bench-top_long` runs the long top-level benches outside CI: a 2,708-vertex citation-like layer, more random mixes of every layer kind and the utilization measure at flen_in 500. No requirement target is measured only there. The tools behind each target are listed in `tools/README.rst`.

`make test-long` runs, outside CI, the tests that were taken out of `make test` so that CI stays near half an hour on eight cores (`long_part` in `dv/benches.mk`, named in the bench table of `dv/README.rst`). They are the release probe on seeds 2, 3 and 127, the completion bound of a read-limited layer (`top_release_d`, `top_release_f`), the victims beside dense-hit, one-term-run and hub-row-pass aggressors (`top_isolation_c`), the kill behind pinned slots (`top_kill_stall`), two wide layers of a context alone (`top_wide_alone`), an INT8 256 to 256 layer of a context alone against a bound from the specified rates (`top_overlap`), the split-mode order test of four BF16 tenants on the shipped build (`top_split_order`, about 19 minutes), the longer row-ahead, port-order, split, BF16 split, held-fault, feature, aggregation-path, interval-order, reopen-race and reduced-size tests, the BF16 streamed and preload tests of `comb_bf16`, the BF16 split tests of `comb_split` other than its rate, `comb_chain_reduced`, and `comb_unit` at full size (`comb_unit_full`). The four targets of the requirements and the rate of every unit keep their measurements in `make test`, and the completion bound of a read-limited layer (bw_cmd page) is measured only in `make test-long`. `make -j6 test-long` last ran on 2026-12-23, on the design before the last mend of the weight-half rule of bw_comb (bw_comb page), and passed: 92 tests with the two listed known failures of `top_isolation_c`, in 39 minutes 28 seconds and 171 processor-minutes while a CI run shared the 8-core machine. It was not run again after that mend.

`make formal` runs the SymbiYosys proofs in `formal/`, `make coverage` measures line and branch coverage under Verilator over the unit benches and five top-level benches with their parts together, `make coverage-report COVERAGE_DIR=build` sums the coverage that the Verilator runs of `make test` wrote, and `make mutants UNITS="..."` plants the one-line faults of `dv/mutants/mutants.tsv` in copies of the RTL and runs each against the test its row names. `.ci/run` installs the Python packages, runs the test command with the proofs and the mutants of every unit beside it (two of each at a time), then the coverage report of the unit benches' Verilator runs, which fails below 90% for any unit, and prints the time of each step. `make bench-top_long` was not run on the design as it stands; its `test_port_utilization_flen_500` was last run on the design before the interval close of a context alone, and its other tests before the third design of the aggregation path. The same layer is measured in `make test` by `top_overlap_b`. `top_smoke` runs one INT8 layer, and `top_reduced` four tests of weighted contexts, hub pieces past the cap and faults, on the reduced sizes of the layout (`syn/bw_size_reduced.vh`) in `make test`, and `top_reduced_b` its eight tests of every layer kind and of kills in `make test-long`. At those sizes `WU_CAP` resets to 512 and is clamped to 16..512, and no rate is specified. `top_release` runs a seeded multi-tenant probe with aborts, kills, faults and reopens among running contexts (seed 1 in `make test`, seeds 2, 3 and 127 in `make test-long`), and `make bench-top_release_long` runs it over seeds 100 to 139 outside CI (67 minutes on the loaded 8-core host, last run on the design before the merge of the reduced sizes; seed 127 is listed in the known issues). `make bench-comb_bf16_reduced` runs the BF16 combination bench on the reduced array outside CI (about nine minutes; it passed 7 tests, without its rate tests, when the combination unit got its reduced sizes, and was not run again after the other units were merged).

Three runs stay outside CI, so that CI runs each test once. `make test-simulator` runs the Verilator benches of `make test` on the simulator, `make coverage` runs `top_random` under Verilator with the other top-level benches it counts, and `make verilator-leaf_fifo_ram` runs the RAM-backed FIFO bench under Verilator. All three last ran, and passed, in `.ci/run` on a clean clone of the design as merged before this split (578 tests passed in that run, with the listed known failures).

### Time in CI

`.ci/run` runs `make test` with the proofs and the mutants beside it, two of each at a time, and prints the time of every step. On a clean clone with an empty HOME, on the design as it lands, it took 35 minutes 56 seconds and 276 processor-minutes on the otherwise idle 8-core machine, which is over the half hour that CI is meant to take on eight cores (listed). It passed: `make test` gave 470 tests with the 6 listed known failures in 2,151 s, the proofs and the mutants (38 killed, the three listed survivors) ended inside that time, and every unit met 90% of its lines and branches. Its longest benches were `top_overlap_b` (1,172 s), `comb_bf16` (858 s), `comb_split` (680 s), `top_corners` (677 s), `comb_bf16_c` (637 s) and `comb_unit` under Verilator (601 s). A run on two cores was not made.

Before the longest tests moved to `make test-long` and the unit models were built at `-Og`, the same clean-clone run on the idle 8-core machine took 61 minutes 37 seconds and 460 minutes of processor time (`make test` 3,678 s, proofs and mutants done after 15 and 17 minutes), and CI of that design on its own host ran 7,359 s and failed, because seed 127 of the release probe passed its wall-clock limit of 1,800 s. With the tests of `make test-long` taken out, but before the model flags and the cheaper pin reads of the top-level environment, a clean-clone run took 31 minutes 44 seconds and 203 processor-minutes while other simulations loaded the machine (load average about 10), and passed with 423 tests and the listed known failures. Its longest benches were `comb_bf16` (987 s), `top_corners` (779 s), `top_targets` (751 s), `comb_unit` under Verilator (723 s, of which 496 s for the model at `-Os`) and `agg` (662 s, 626 s for the model). The aggregation model at `-Og` with its functions split at 2,000 statements needs about 240 s of processor time for its build and both parts, against about 780 s at `-Os`, with the same coverage points and rate figures. A run on two cores was not made.

`make synth` synthesizes the full-size block with its RAMs on the ASAP7 macros (`syn/bw_gnn_macros.f`) one unit at a time, each alone with the port budgets of `syn/unit.sdc`, then joins the unit netlists under `bw_gnn` in two pieces and times the paths between units at the slow corner against `syn/bw_gnn.sdc`. The units run side by side as memory allows and the run prints the peak memory of every step. It prints cells, flip-flops, macros and area per unit, each unit's worst slack and failing endpoints and the twenty worst paths, and fails on negative setup slack or a missing report. It needs `FLOW_HOME` to point at the OpenROAD flow scripts, and it runs outside CI. A run that synthesized every unit took 27 minutes on the shared 8-core host at three steps of two threads, and the largest step peaked at 10.5 GB (the joined piece of bw_edge, bw_gather, bw_agg and bw_pipe; bw_comb alone 9.2 GB). `make synth UNIT=name` synthesizes and times one unit alone (see `doc/layout.rst`). `make pnr` takes all eleven units one at a time, whole or at the reduced sizes of `syn/bw_size_reduced.vh` (`PNR_REDUCED`), through synthesis, layout at both corners, the proof that each routed netlist equals its RTL and the check that each synthesized netlist leaves reset with its control outputs known (`make pnr UNIT=name` for one unit, `PNR_LAYOUT=0` to stop after synthesis and the reset check). bw_mpu, bw_host, bw_rob, bw_marb and bw_cmd are laid out whole, and bw_edge, bw_gather, bw_agg, bw_pipe, bw_comb and bw_post at the reduced sizes. bw_mpu, bw_host, bw_rob and bw_marb pass on the delivered RTL, and bw_pipe passed on an earlier RTL of its own (the layout guide names the commit of every result). bw_cmd, bw_edge, bw_gather and bw_agg route with no violation and meet setup and hold at both corners, but the proof of their routed netlists gave no verdict. bw_post does not route and bw_comb (1.1 million cells at its reduced size) is not laid out. `make netlist-top` synthesizes the reduced `bw_gnn` one unit at a time and runs one INT8 layer on its netlist. Its synthesis runs in 3.8 GB, and its simulation was stopped for memory at 13.6 GB, so no top-level test has passed on a synthesized netlist. The layout guide, `doc/layout.rst`, gives the figures, and these targets run outside CI. The block is not at release 1.0, because victim tests are missed, features are listed as not built, six units do not pass `make pnr` and no top-level test has passed on a synthesized netlist. The full-size block misses the clock in `make synth` (-503.9 ps).

## Measured results

Targets are measured with `RD_TB` and `WR_TB` rate 0 (unlimited) unless a row says otherwise.

| Target | Required | Measured | Make target and test |
| --- | --- | --- | --- |
| DRR shares, eight contexts weighted 1,1,1,1,2,2,4,4 over 40,000 cycles, each with 8,192 vertices of 8 in-edges from distinct uniform sources, INT8 SUM_COEF with self loops, 16 to 16, `QUANTUM` and `WU_CAP` 64 | within 5% of each weight share | 0.5% worst on dispatched edges (`top_targets.test_fairness_share`); with INT8 layers of 1,500 vertices of 8 in-edges, 16 to 16, on a fixed 170-cycle memory, counted as rowidx entries first read at the ports in every window that starts 4,000 to 12,000 cycles after the doorbells, in steps of 250: 4.9% worst with unlimited buckets and 4.9% worst with every context read-limited as the driver opens it (8 beats per 16 cycles, depth 512), all 33 windows within 5% in both (a thin margin, listed); every wait within the specification's bound | `make test`: `top_targets.test_fairness_share`, `top_shares_b.test_shares_unlimited`, `top_shares.test_shares_read_limited`, `unit_cmd.test_fairness`, `unit_cmd.test_read_limited_shares` |
| Read-port utilization, 2,048 vertices, degree 8, 128 INT8 features, 170-cycle memory (every vertex 8 in-edges from distinct uniform sources, INT8 SUM_COEF with self loops, 128 to 128) | at least 85% | 88.6% on the merged design, 88.4% with the row pass of bw_edge alone (83.0% with its first build, 69.7% before it, 21.0% in the first build); 57.3% at flen_in 16; 75.5% at flen_in 500 for a context alone (2,048 vertices of 0 to 16 in-edges, INT8 SUM_COEF with self loops, 500 to 128, at the figure stated before, the layer done after 97,691 cycles, listed); `test_port_utilization_flen_500` of `make bench-top_long` was not run on this design | `make test`: `top_targets.test_port_utilization`, `test_port_utilization_flen_16`, `top_overlap_b.test_utilization_flen_500_alone` |
| Victim with half the weight against a power-law aggressor with hubs (victim 400 vertices of a citation-like graph of average degree 4, INT8 SUM_COEF with self loops, 128 to 64; aggressor 2,000 vertices with Zipf in-degrees of average 6 and four hubs of 6,000 in-edges, INT8 128 to 64, posted 500 cycles before; equal weights) | within 2.2 times solo | 1.97 times (1.84 on an earlier design, 1.64 before the row pass); in `top_isolation_c`, with a victim of 400 vertices of 8 in-edges from distinct uniform sources, 1.41 when the same aggressor is posted 3,000 cycles before, after the hub pieces' row passes, 2.43 beside a dense aggressor whose units hit (2,048 vertices of 32 in-edges from rows 0 to 127, INT8 128 to 64, posted 8,000 cycles before; 1.61 before the row pass, not met, listed), above 3.0 beside an aggressor of one-term runs (6,144 vertices, each with one in-edge from the first 32 rows of each of six bands of 1,024 rows, INT8 100 to 64 without self loops, posted 5,000 cycles before; not met, listed) | `make test`: `top_targets.test_victim_slowdown`; `make test-long`: `top_isolation_c` |
| Victim against a read-throttled aggressor (8 beats per 16 cycles, depth 512), or beside a context limited to 1 or 2 beats per 16 cycles (victim 400 vertices of 8 in-edges from distinct uniform sources, INT8 SUM_COEF with self loops, 128 to 64; aggressor 2,000 vertices of the same degree, INT8 500 to 64, posted 500 cycles before; equal weights) | within 2.2 times solo, read beats within depth plus rate | 1.57 times, read beats within the bound on the port trace; beside the limited contexts within the limit (1.02 and 1.02 times on an earlier design, not read again), for an unlimited layer of 96 vertices at 500 to 128 beside 2,000 vertices at 500 to 128 limited to 1 beat per 16 cycles with depth 128, and one of 384 vertices at 128 to 64 beside 2,000 at 128 to 64 limited to 2 beats per 16 cycles with depth 256, all of degree 8 at equal weights | `make test`: `top_isolation.test_victim_read_throttled`, `top_ports.test_throttled_reads_beside_unlimited`, `test_read_limited_turn_beside_unlimited` |
| Victim against a wide-layer or a write-throttled aggressor (victim as in the row above; wide aggressor 512 vertices of one in-edge, INT8 1,024 to 1,024; write-throttled aggressor at 1 beat per 16 cycles with depth 64, 1,024 vertices of 4 in-edges, INT8 128 to 1,024; both SUM_COEF with self loops, posted 500 cycles before; equal weights) | within 2.2 times solo | 1.31 and 1.04 times; 1.04 times for a victim of weight 4 (512 vertices of 8 in-edges, INT8 64 to 64) beside an aggressor of weight 4 with two layers of 256 vertices of 2 in-edges, INT8 1,024 to 1,024, posted 3,000 cycles before, on a fixed 170-cycle memory, and 1.01 times when the victim is opened, reopened after a close or after an abort 3,000 cycles after that aggressor started alone; beside aggressors that started alone 3,000 cycles before, 1.02 times after a descriptor fault beside two BF16 512 to 512 layers of 512 vertices, 0.95 times beside an INT8 GIN chain of 256 vertices (512, 512, 512) and 0.99 times after a descriptor fault beside two INT8 1,024 to 256 layers; beside two INT8 512 to 512 layers of 128 vertices of 0 to 128 in-edges (64 on average), 0.95 times when the victim is opened after a reset 3,000 cycles after the aggressor's doorbell and 1.83 times when it is open from the start and posted then; beside two INT8 SUM 1,024 to 1,024 layers of 256 vertices of exactly 128 in-edges without self loops, 0.95 and 1.70 times in the same two ways; 1.88 times against a write-throttled aggressor whose intervals exceed its bucket (2 beats per 16 cycles, depth 64, 2,048 vertices of one in-edge, INT8 16 to 64 without self loops, weight 2 beside a victim of 200 vertices at weight 4); not done within 3.0 times next to both aggressors at once, each at weight 2 beside a victim at weight 4 (not met) | `make test`: `top_isolation.test_victim_wide_aggressor`, `top_shares_c.test_victim_beside_wide_layers`, `top_shares_d.test_victim_opened_late`, `top_shares_e.test_victim_reopened_late`, `top_shares_f.test_victim_aborted_reopened_late`, `test_victim_reopened_beside_wide_layers`, `top_late_victims`, `top_late_victims_c`, `top_late_victims_d`, `top_late_victims_b` to `top_late_victims_g`, `test_victim_write_throttled`, `top_aggpath.test_write_throttled_interval`, `top_split.test_victim_two_aggressors` |
| Edge stream of bw_edge, dense and sparse work units | four terms per cycle | 3.97 terms per cycle from the first edge to the marker of the dense case (3,537 cycles against 3,555); a sparse work unit of 4,096 terms over 2^20 rows takes 12,366 cycles against 1,126, and rows leave at 0.656 per cycle against the ports' 1.0 at a window height of 2,048 (not met) | `make test`: `unit_edge.test_window_rate`, `test_dense_rate`, `test_sparse_rate`, `test_sparse_port_rate` |
| Aggregation on resident 128-byte INT8 rows in runs of about nine terms, with backpressure | at least 3.0 terms per cycle | 3.59 in the engine, 3.12 in the gather beats (2.41 on sparse units) | `make test`: `agg.test_gcn_rate`, `unit_gather.test_read_rate` |
| BF16 aggregation, degree-8 rows of 128 and 256 elements | at least 0.9 chunks per cycle, bit-exact | 0.989 and 0.996 | `make test`: `agg.test_bf16_rate` |
| Read-limited layer alone, 8 read beats per 16 cycles, against the bound of the bw_cmd page (Completion bound of a read-limited layer), solo time plus the refill of every need and unreserved read at the rate, which holds where dispatch waits only on the bucket | within the bound | 1.08 of the bound (36,937 cycles, 3.05 times solo, not met, listed) on a context reopened on hub pieces at depth 256 (BF16 MAX without self loops, 46 vertices with two hubs of 1,100 in-edges, 100 to 16, `WU_CAP` 16); 0.73 of the bound (22,928 cycles, 1.29 times solo) at depth 512 on rows that all miss (352 vertices, of which 32 take 10 in-edges each, INT8 SUM_COEF with self loops, 500 to 128, every row read once); missed at depths of 64 and 128 beats, where each work unit waits for a half of its own (listed) | `make test-long`: `top_release_d.test_reopened_limited_hub_pieces`, `top_release_f.test_example_context_rows_miss` |
| Abort or fault to quiesced, others running | within 1,500 cycles | met in every abort, fault and quiesce test; 60 to 176 cycles with rows running ahead; 8 cycles for a context whose rows waited for slots that another context pins | `make test`: `top.test_abort`, `top_rowahead`, `top_stress.test_quiesce_then_reset`, `top_isolation.test_abort_waiting_on_bucket`; `make test-long`: `top_rowahead_b`, `top_rowahead_c`, `top_rowahead_d`, `top_kill_stall.test_kill_behind_full_slots` |
| Combination rate, INT8 500 to 128 and 128 to 128 | 2,048 MACs per cycle (31.25 and 8 cycles per vertex) | 2,047 and 2,046 (31.26 and 8.01 cycles per vertex) joined; 1,024 and 1,047 on each pair in split mode (62.52 and 61.12 cycles per vertex at 500 to 128) | `make test`: `comb_bf16.test_rate_int8`, `test_rate_int8_short`, `comb_split.test_split_rate` |
| Combination rate, BF16 128 to 128 | 512 MACs per cycle (32 cycles per vertex), each split pair at half | 512 (32.01 cycles per vertex) joined; 256 on each pair in split mode (64.00 cycles per vertex); 4.26 and 6.01 cycles per vertex at 17 to 128 and 24 to 128 in the unit, against 4.47 and 6.22 allowed | `make test`: `comb_bf16.test_rate_bf16`, `test_rate_bf16_17`, `test_rate_bf16_24`, `comb_split_b.test_split_rate_bf16` |
| Combination rate at the output rows, one context of 384 vertices with self loops only, fixed 40-cycle memory | `max(flen_in, 66)` INT8 or `max(4 * flen_in, 66)` BF16 cycles per 64-wide tile | met within 1% at INT8 66, 67, 80 and 96 to 128, INT8 256 and 300 to 64, and BF16 17 and 24 to 128 (4.12, 4.19, 5.00, 6.00, 8.00, 9.38, 4.25 and 6.00 cycles per vertex, each at its rate), and at INT8 64, 66, 130 and 200 to 64 and BF16 17 to 64 (2.06, 2.06, 4.06, 6.25 and 2.12) | `make test`: `top_comb_rate`, `top_comb_rate_b`, `top_comb_rate_c` |
| Unit layout at 425 MHz, both corners | every net routed, no router DRC, no negative setup or hold slack, routed netlist equal to its RTL | bw_mpu, bw_rob, bw_host and bw_marb pass on the delivered RTL (commit 4256c41; bw_mpu on a core of 25% after 88 cut spacing violations at 35%); bw_pipe (reduced) passed on the RTL of commit aeb20b9, bw_cmd (whole) routed and met timing with no proof verdict on that of daab034, and bw_edge, bw_gather and bw_agg (reduced) on that of aeb20b9, all changed since and not laid out again; bw_post did not route and bw_comb is not laid out (missed after two attempts, see `doc/layout.rst`) | `make pnr UNIT=name` |
| Line and branch coverage of each unit | 90% | 94.2% or more (bw_host branches) over the unit benches alone, as CI runs it, with bw_comb measured on the reduced array (96.3% of lines, 97.5% of branches) | `make coverage-report COVERAGE_DIR=build` after `make test` |
| Mutants caught | all but two waived | 38 killed, 2 waived (m12, m29), m21 proved equivalent, over 41 rows | `make mutants` (in `.ci/run` on a clean clone of the merged design) |
| Clock on ASAP7, slow corner, before layout | 425 MHz (2,353 ps) | not met after two runs of the unit-by-unit synthesis: -503.9 ps (about 350 MHz, 54,768 failing endpoints), worst in bw_edge; the single-run synthesis of the whole block gave -606.1 ps on the merged design before the latest fixes and -351 ps at best on an earlier design | `make synth` |

The tools behind each target are listed in `tools/README.rst`.

The last complete `make synth` gives these cells, flip-flops, macros and areas per unit from the synthesis of each unit alone, and the worst slack and failing endpoints of each unit from its paths between registers and the paths between units in the joined netlist. bw_gather was synthesized again in that run, and the other units kept their netlists of the run before it, whose RTL is the same. bw_comb is most of the block, and its flip-flops are broken down in the known issues.

| Unit | Cells | Flip-flops | Macros | Area (um2) | Worst slack (ps) | Failing endpoints |
| --- | --- | --- | --- | --- | --- | --- |
| bw_host | 41,547 | 10,155 | 0 | 5,885.7 | +159.8 | 0 |
| bw_mpu | 16,655 | 1,823 | 0 | 2,195.5 | -224.4 | 183 |
| bw_marb | 34,823 | 6,699 | 0 | 4,761.8 | -296.2 | 171 |
| bw_rob (both) | 45,662 | 12,740 | 4 | 7,813.6 | -221.5 | 1,154 |
| bw_cmd | 117,328 | 27,176 | 16 | 21,682.2 | -216.0 | 237 |
| bw_edge | 436,553 | 63,218 | 646 | 236,637.9 | -503.9 | 49,479 |
| bw_gather | 691,510 | 67,248 | 598 | 253,770.2 | -207.7 | 317 |
| bw_agg | 1,663,631 | 326,135 | 169 | 280,641.1 | -161.7 | 407 |
| bw_pipe | 424,226 | 27,619 | 1,040 | 339,496.7 | +169.9 | 0 |
| bw_comb | 3,543,548 | 728,229 | 1,388 | 1,044,409.9 | -238.1 | 2,476 |
| bw_post | 455,778 | 85,732 | 681 | 253,409.5 | -170.0 | 344 |
| block | 7,471,303 | 1,356,774 | 4,542 | 2,450,706.3 | -503.9 | 54,768 |
