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
| AXI4-Lite register map for eight contexts, doorbells, status, quiesce, interrupt lines, completion records | built |
| Descriptor validation, work-unit planner with hub pieces, weighted DRR scheduler with an in-flight limit, layer barrier | built |
| Window checks in 64-byte granules, StreamID and QoS on every request | built |
| Priority batching with aging, read token buckets with reservation per work unit at dispatch, write buckets enforced at dispatch, port and bank selection | built |
| 128 reads in flight per port over 32 IDs, error faults, drain on kill | built |
| CSC windows with sliding and shrinking, source-row dedup, input buffer with tags and pins | built |
| INT8 aggregation (SUM, SUM_COEF, MEAN, MAX, MIN), BF16 aggregation | built |
| Up to four INT8 terms of one destination run per cycle on rows of up to 128 elements (two up to 256), from beats of up to four rows of a 16-bank input buffer | built; beats of several destinations not built |
| INT8 combination in the joined 32x64 array, bias, requantization, ReLU, readout | built |
| Sampled layers (GraphSage) | built |
| BF16 combination at a quarter of the INT8 rate, BF16 post processing and readout | built |
| Chained layers (GIN MLP): second combination pass over hidden rows kept in the aggregation buffer | built |
| Split array mode | not built |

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
make -j4 lint test elab
```

`make lint` runs Verilator and slang on the shipped build (`rtl/bw_gnn.f`). `make test` runs every unit and top-level cocotb bench on the simulator and one bench under Verilator, and fails on any failed test or on a bench that ran no test. `make elab` reads the whole design into synthesis and fails on any latch, combinational loop, undriven or multiply driven net. `make model` runs the protocol models (outside CI). `make bench-top_long` runs the long top-level tests (a full-size citation graph and more random mixes), which take too long for CI and are not part of `make test`. The tools behind each target are listed in `tools/README.rst`.

`make formal` runs the SymbiYosys proofs in `formal/`, `make coverage` measures line and branch coverage of the unit benches under Verilator, and `make mutants UNITS="..."` plants the one-line faults of `dv/mutants/mutants.tsv` in copies of the RTL and checks that their tests catch them. `.ci/run` installs the Python packages, runs the test command, then `make formal coverage` and the mutants of every unit.

## Measured results

| Target | Required | Measured | Make target and test |
| --- | --- | --- | --- |
| DRR shares, eight contexts weighted 1,1,1,1,2,2,4,4 over 40,000 cycles | within 5% of each weight share | 36.9% worst at the ports (not met, the aggregation engine runs slower than its estimate); 1.2% on dispatched edges in the unit bench | `make test`: `top_targets.test_fairness_share`, `unit_cmd.test_fairness` |
| Read-port utilization, 2,048 vertices, degree 8, 128 INT8 features, 170-cycle memory | at least 85% | 21.0% (not met) | `make test`: `top_targets.test_port_utilization` |
| Victim with half the weight against a power-law aggressor with hubs | within 2.2 times solo | 4.01 times (not met, the aggregation engine runs slower than its estimate) | `make test`: `top_targets.test_victim_slowdown` |
| Abort or fault to quiesced, others running | within 1,500 cycles | met in every abort, fault and quiesce test | `make test`: `top.test_abort`, `top_stress.test_quiesce_then_reset` |
| Combination rate, INT8 500 to 128 and 128 to 128 | 2,048 MACs per cycle (31.25 and 8 cycles per vertex) | 2,043 and 2,030 (31.32 and 8.07 cycles per vertex) | `make bench-comb_bf16`: `test_rate_int8`, `test_rate_int8_short` |
| Combination rate, BF16 128 to 128 | 512 MACs per cycle (32 cycles per vertex) | 512 (32.01 cycles per vertex) | `make bench-comb_bf16`: `test_rate_bf16` |
| Line and branch coverage of each unit | 90% | 95.2% or more on the unit benches, measured before the BF16 and chained-layer logic of bw_comb and bw_pipe | `make coverage` |
| Mutants caught | all but two waived | 27 killed, 1 shown equivalent, 2 waived | `make mutants` |
| Clock on ASAP7 | 425 MHz | not measured | `make synth` is not set up |

The tools behind each target are listed in `tools/README.rst`.
