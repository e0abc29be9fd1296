Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan, and a second set of cases was later worked through the plan in the same way. Each row gives the failing case, its severity, the fix now in the specification or the reason for none, and the test or run that covers it. A row whose covering test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Two contexts with rows of 1 and 1,024 INT8 elements share the input buffer with per-context slot geometry, so one context's fill overwrites the other's pinned rows and a later hit returns the other context's data.
     - high
     - Slot geometry is buffer-wide; a work unit with another geometry waits until every window in flight retires.
     - Not yet: top-level test of flen 1 and 1,024 interleaved on two contexts, and 500 then 128 on one context.
   * - DR-02
     - Row tags in RAM survive reset and epoch counters restart or wrap, so a context hits on a previous tenant's row.
     - high
     - Per-slot valid bit and in-flight interval id in flops, cleared in one cycle on interval retire, kill, geometry change and reset.
     - Not yet: top-level test from random initial state, and a reopened context reading new data at the same rows.
   * - DR-03
     - A throttled context holds the in-order aggregation path or the single output buffer for thousands of cycles and slows every other context.
     - high
     - Token buckets may go into debt and are enforced at dispatch; requests are held only below a debt floor; the output buffer has two regions. The second review (case 4 below) shows the floor is still not right.
     - Not yet: victim and aggressor target test with a read-throttled and a write-throttled aggressor.
   * - DR-04
     - A reset with bursts and reads outstanding leaves the interconnect completing them against later transactions.
     - high
     - The interface specification requires the memory ports to be reset with their interconnect, and provides ``QUIESCE`` for software.
     - Not yet: reset in mid-traffic with the memory model reset too, quiesce then reset, and an access in the first cycle after reset.
   * - DR-05
     - A window check on whole ranges faults a legal row that ends mid-beat at the window end, and a byte-exact check lets the rest of the beat reach the port.
     - medium
     - Windows in 64-byte granules, checked on whole beats.
     - Not yet: bw_mpu proof and a top-level test with a row ending mid-beat at the window end.
   * - DR-06
     - A layer whose input is the previous layer's output is dispatched while that output is still being written.
     - high
     - Per-context layer barrier on completion of every write.
     - Not yet: two dependent layers on one context under random write latency.
   * - DR-07
     - A quantum of 4,096 edges makes one DRR round longer than the 40,000-cycle measurement.
     - high
     - Signed deficit, ``QUANTUM`` register below the unit size, ``WU_CAP`` register, share error stated in the specification.
     - Not yet: fairness target test and the scheduler wait-bound proof.
   * - DR-08
     - Charging edges lets an aggressor's hub pieces, which cost more cycles per edge, take most of the engine.
     - high
     - Work units are charged engine cycles, corrected at retire.
     - Not yet: victim and aggressor target test with hubs.
   * - DR-09
     - GIN with eps = 0.1 needs a self weight above 1.0 and the chain flag on the first descriptor to size the interval.
     - medium
     - Self weight field (Q2.14 or BF16); ``mlp_next`` and ``hidden`` on the first descriptor; the pair is checked together.
     - Not yet: GIN test with eps = 0.1 and flen_in 602, and a chain with its second descriptor missing.
   * - DR-10
     - Fixed intervals of 256 vertices used a quarter of a half, so aggregation ran only one interval ahead.
     - high
     - An interval fills a half and closes early only at a context switch or layer end; tags are shared across its work units.
     - Not yet: port-utilization target test.
   * - DR-11
     - Rows padded to whole RAM words overflow a half at flen 602.
     - medium
     - ``V_MAX`` uses rows padded to 16 elements.
     - Not yet: top-level tests at flen 602 and 500 with a hidden width of 128, filling a half.
   * - DR-12
     - One-beat reads hold a slot for a whole round trip, so 128 slots carry at most 73% of a port.
     - medium
     - Feature, output, weight and bias pointers must be 128-byte aligned; rows of 64 bytes or less are a stated limit.
     - Not yet: misalignment validation test; utilization at flen 16 measured and listed.
   * - DR-13
     - MAX over all-negative terms read a zero from an untouched partial row; a single BF16 destination with a short row cannot keep a three-stage adder busy.
     - medium
     - A destination starts from its first term; BF16 interleaves up to four destinations; the one-destination case is a stated limit.
     - Not yet: INT8 MAX with all-negative terms across windows, BF16 MAX with NaN and infinity.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A wide layer (1,024 to 1,024, one edge per vertex) costs 128 times more combination than aggregation cycles, so charging aggregation cycles alone lets it hold both halves and slows a victim about 100 times.
     - high
     - A work unit is charged the larger of its aggregation and combination estimates (interface specification, Work units and scheduling). Limiting work units by combination cycles is not adopted yet.
     - Not yet: victim test against a wide-layer aggressor.
   * - 2
     - INT8 MEAN with 15 fraction bits saturates after 517 terms of 127, so a hub's mean is wrong and the model agrees because it follows the same rule.
     - high
     - MEAN accumulates integers without fraction bits and the input stage scales by ``recip(n)`` into Q16.15 (interface specification, INT8 aggregation).
     - Not yet: MEAN on a hub of 2,048 in-edges of value 100.
   * - 3
     - Window forming that scans every column cursor per window costs about a million visits for a work unit of 4,096 edges on a large sparse graph.
     - high
     - The choice is made in bw_edge and described in its unit page.
     - Not yet: work unit of 1,024 columns and degree 4 over a wide row range, cycles measured.
   * - 4
     - With the driver's token settings, a debt floor either stalls every tenant behind one unit or lets a context read far above its rate.
     - high
     - None yet. The specification still has the floor; a reservation of a unit's worst-case beats at dispatch is the candidate fix.
     - Not yet: read-throttled aggressor test. Listed in the known issues.
   * - 5
     - A hub's self edge can be inserted by two pieces or by none when a piece boundary falls near row ``v``.
     - medium
     - Hubs are cut every ``WU_CAP - 1`` real edges and a per-context flag decides which piece inserts the self edge (interface specification, Work units and scheduling).
     - Not yet: hub with a self loop whose row lies at a piece boundary.
   * - 6
     - With one INT8 element per lane per cycle, aggregation of the target graph takes at least 9,216 cycles, so the ports can be busy at most about 78% of the time.
     - high
     - None yet. Two INT8 elements per lane per cycle with a matching gather width is the candidate fix.
     - Not yet: port-utilization target test. Listed in the known issues.
