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
| AXI4-Lite register map for eight contexts, doorbells, status, irq | see the known issues |
| Descriptor validation, work-unit planner, weighted DRR scheduler | see the known issues |
| Window checks, StreamID and QoS on every request | see the known issues |
| Priority batching, token buckets, port and bank selection | see the known issues |
| 128 reads in flight per port over 32 IDs, error faults, kill drain | see the known issues |
| INT8 GCN layer end to end (SUM_COEF, self loop, bias, requantization, ReLU) | see the known issues |
| BF16, sampling, GIN chaining, readout | not built yet |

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
make lint test elab
```

`make lint` runs Verilator and slang on the shipped build (`rtl/bw_gnn.f`). `make test` runs every unit and top-level cocotb bench on the simulator and one bench under Verilator, and fails on any failed test or on a bench that ran no test. `make elab` reads the whole design into synthesis and fails on any latch, combinational loop, undriven or multiply driven net. `make model` runs the protocol models (outside CI). The tools behind each target are listed in `tools/README.rst`.

`.ci/run` installs the Python packages and runs the test command.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| DRR shares, eight contexts weighted 1,1,1,1,2,2,4,4 over 40,000 cycles | within 5% | not measured yet | |
| Read-port utilization, 2,048 vertices, degree 8, 128 INT8 features | at least 85% | not measured yet | |
| Victim with half the weight against a power-law aggressor | within 2.2 times solo | not measured yet | |
| Abort or fault to quiesced, others running | within 1,500 cycles | not measured yet | |
| Clock on ASAP7 | 425 MHz | not measured yet | |
