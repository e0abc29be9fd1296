bw_edge
=======

The edge unit takes work units from ``bw_cmd``, reads their part of the CSC arrays into one of eight slots, checks it, and turns it into shard windows. For every window it sends the distinct source rows to ``bw_gather`` on ``m_row_*`` and the window's edges on ``m_edge_*``, in the summation order of the interface specification. The unit is built from ``bw_edge`` (slots, reads, response path and slot RAMs) and ``bw_edge_scan`` (checks and windows), which contains ``bw_edge_init`` (column pass), ``bw_edge_sort`` (sampled columns), ``bw_edge_heads`` (column heads, smallest head and next column) and ``bw_edge_out`` (output queues).

Slots and reads
---------------

A work unit is accepted while a slot is free. Its info vector is kept in the slot, and the slot's context is the owner tag. Slots are read and scanned in dispatch order, so the edge stream keeps the order in which ``bw_cmd`` dispatched.

For each slot the unit reads four ranges of the graph window through lane ``BW_RD_EDGE``. A range is read as whole 64-byte beats, two beats at a time from an even beat and one beat otherwise, so no read crosses a 128-byte boundary.

.. list-table::
   :header-rows: 1

   * - Range
     - Bytes
     - Read when
     - Beats per slot
   * - colptr
     - ``colptr + 4 * FIRST_VERTEX``, ``4 * (NUM_VERTEX + 1)``
     - always
     - 72
   * - rowidx
     - ``rowidx + 4 * FIRST_EDGE``, ``4 * NUM_EDGE``
     - ``NUM_EDGE`` > 0
     - 264
   * - coef
     - ``coef + 2 * FIRST_EDGE``, ``2 * NUM_EDGE``
     - SUM_COEF
     - 136
   * - selfcoef
     - ``selfcoef + 2 * FIRST_VERTEX``, ``2 * NUM_VERTEX``
     - SUM_COEF with ``self_loop``
     - 40
   * - sidx
     - ``coef + 4 * FIRST_EDGE``, ``4 * NUM_EDGE``
     - ``sampled``, in place of all the others
     - 264 (the rowidx RAM)

The read tag holds the slot (bits 15..13), the range (bits 12..11) and the beat within the range (bits 10..0). Beats of both ports go into one queue per port, and the queue heads are written into four 512-bit RAMs, one per range, two beats per cycle when the heads belong to different ranges. The eight slots take 512 beats each, which is the 256 KB edge buffer. At most 64 beats may be requested and not yet written, so neither queue can overflow although the responses have no backpressure. A slot is ready for the scan when every requested beat is written.

An error response is not written. The read tracker faults the context, and the slot waits for the kill.

Checks
------

Every check reports the bus address of the offending element (graph window base times 64 plus the element's offset) on the fault port, once, and the scan then holds the work unit until ``ctx_kill`` drops it.

.. list-table::
   :header-rows: 1

   * - Fault
     - Condition
     - Element
   * - ``SLICE``
     - not a hub: ``colptr[FIRST_VERTEX]`` differs from ``FIRST_EDGE``, or ``colptr[FIRST_VERTEX + NUM_VERTEX]`` differs from ``FIRST_EDGE + NUM_EDGE``
     - that colptr entry
   * - ``SLICE``
     - hub piece: ``colptr[v]`` above ``FIRST_EDGE``, or ``colptr[v + 1]`` below ``FIRST_EDGE + NUM_EDGE``
     - that colptr entry
   * - ``ROW_RANGE``
     - a row index at or above ``nv``
     - that rowidx entry
   * - ``ROW_ORDER``
     - a row index below the previous one of the same column
     - that rowidx entry

Under ``sampled`` only ``ROW_RANGE`` applies, to filled slots. A row index is checked before it is sent, so no out-of-range row reaches ``bw_gather``. Edges sent before a ``ROW_ORDER`` fault may already be on their way, as the interface specification allows. A colptr slice that decreases inside the work unit is not faulted here, because ``bw_cmd`` faults it with ``COLPTR``. Each column's edge range is clamped to the work unit, so the scan still ends.

Windows
-------

The window height ``H`` follows the input-buffer geometry of ``bw_gather``: a row is ``L = flen_in * esize`` bytes and ``R = ceil(L / 64)`` beats, the slot stride ``S`` is ``R`` when ``L`` is a multiple of 64 and ``R + 1`` otherwise, ``N`` is the largest power of two with ``N * S <= 8192``, at most 4,096, and ``H = N / 2``.

.. list-table::
   :header-rows: 1

   * - ``S``
     - 1 or 2
     - 3 to 4
     - 5 to 8
     - 9 to 16
     - 17 to 32
     - 33
   * - ``H``
     - 2,048
     - 1,024
     - 512
     - 256
     - 128
     - 64

The scan first passes over the work unit's columns once. For each column it reads the column's edge range from colptr and the row and coefficient of its first edge, and writes the column's cursor, end, head row, head coefficient, self-edge flag and self coefficient into a 1,024-entry state RAM. It also keeps, in flops, the column's effective head: the row of its next real edge, or its own vertex while the self edge is still to come and lies below that row.

Each window then runs these steps:

1. The smallest effective head over all columns is found in two registered steps of 32. This is the window start, so empty rows are skipped (sliding). If no column has a term left, the work unit ends.
2. The window covers ``start`` to ``start + H - 1``. Every column whose effective head lies in the window is marked in a 1,024-bit mask. Pulling the end back to the last row with an edge (shrinking) does not change which terms fall inside, so the unit does not compute it.
3. The marked columns are taken in ascending order through a two-level priority encoder. While a column's run streams, the state of the next marked column is read. The state holds the row and coefficient of the column's next edge, so the first term of the next column is sent in the cycle the current run ends, and a run costs only its terms. A sampled column keeps one extra cycle per run, because its rows come from the sorted RAM.
4. A run emits the column's terms from the cursor while the row is inside the window. The self edge goes out at its own row, ahead of real edges from the same row. A new row is tested against an ``H``-bit bitmap of the window and, if new, is queued for ``m_row_*``.
5. At the end of the window the last row carries ``m_row_win_last`` and the last edge ``m_edge_win_last``.

Columns with no term in the window are not visited, so the cost of a window follows its terms and not the width of the work unit.

A sampled work unit has no colptr. Its column ``j`` owns slots ``j * samples`` to ``j * samples + samples - 1`` of the sidx block, which are in no particular order. In place of the column pass, the scan loads a column's slots into 64 registers, one per cycle, and then writes each slot into a 4,096-entry sorted RAM at its rank: the number of smaller values plus the number of equal values in earlier slots. An empty slot (0xFFFFFFFF) ranks after every row, so the column's range ends after its filled slots, and a row repeated in several slots stays once per slot. The windows then read rows from the sorted RAM. This costs ``2 * samples + 2`` cycles per column.

The self edge of a hub uses a per-context flag, cleared by the first piece. A piece inserts the self edge when the flag is clear and either the vertex is at or below the row of the piece's last real edge or the piece is the last one, and then sets the flag.

Output streams
--------------

Rows go out with the info of their work unit from an 8-entry queue. Edges wait in a 4,096-entry queue and are released a window at a time, once the last row of that window has been taken on ``m_row_*``. This keeps every row ahead of the edges that use it, and a window of up to ``WU_CAP`` terms always fits. A marker follows the last window of every work unit, also when the work unit has no terms, and the edge info comes from a 4-entry queue that advances with the marker.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``dst``
     - ``v - IV_BASE``
   * - ``coef``
     - real edge: ``coef[e]`` under SUM_COEF, else 0. Self edge: ``selfcoef[v]`` under SUM_COEF, ``self_weight`` under SUM, else 0
   * - ``run_first``, ``run_last``
     - first and last term of the column in this window
   * - ``dst_first``, ``dst_last``
     - first and last term of the column in the work unit
   * - ``win_last``
     - last term of the window

When a context is killed, the scan closes the open window on both streams (its last edge carries ``run_last`` and ``win_last``) and sends the marker, so that ``bw_gather`` keeps its window count. Downstream units drop these items as belonging to a killed context. Slots of the context are freed, and the credits of beats that will not arrive are returned. ``idle[c]`` is low while a slot, the scan or an output queue holds work of context ``c``, and while either response queue holds any beat.

Scan states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Action
   * - ``S_IDLE``
     - take the oldest ready slot
   * - ``S_HUB``, ``S_HUB2``
     - hub piece: read the last row and decide the self edge
   * - ``S_SLOAD``, ``S_SRANK``, ``S_SSTAT``
     - sampled: load a column's slots, write them at their ranks, write its state
   * - ``S_INIT``
     - one pass over the columns, one column per cycle
   * - ``S_MIN1``, ``S_MIN2``
     - smallest effective head
   * - ``S_WIN``, ``S_MASK``, ``S_FIRST``
     - open the window, mark its columns, read the first column state
   * - ``S_COL``, ``S_EDGE``
     - stream the runs of the marked columns
   * - ``S_WEND``
     - close the window and release its edges
   * - ``S_MARK``
     - send the marker and free the slot
   * - ``S_FAULT``
     - wait for the kill after a fault
   * - ``S_ABORT``
     - close the open window, send the marker, free the slot

Throughput
----------

The unit figures come from ``make bench-unit_edge`` (tests ``test_throughput`` and ``test_sparse_wide``) with ready sinks and a fixed 170-cycle memory. They are measurements, not targets.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles per term
   * - 2,048 vertices, 0 to 8 in-edges each, self loops, INT8 flen_in 128 (``H`` = 1,024)
     - 1.52
   * - the same at flen_in 500 (``H`` = 256)
     - 1.39
   * - 1,024 columns of degree 4 over 2^20 rows, BF16 flen_in 1,024 (``H`` = 64, 3,278 windows)
     - 7.99

A scan that visits every column in every window would take about 3.3 million cycles for the last case. The remaining cost per work unit is the column pass (one cycle per column) and about six cycles per window, on top of one cycle per term. A run also costs one more cycle when it ends while an output queue is full, and on sampled layers.

The requirements' port-utilization target (2,048 vertices of in-degree 8, INT8 flen 128, a fixed 170-cycle memory) is measured by ``make bench-top_targets`` (test ``test_port_utilization``). It reads 0.210 against the target of 0.85, which is a known failure. The layer reads 9,525 beats over 22,701 aggregation cycles. The feature rows are reused across each interval, so 9,525 beats is about what the layer needs. The layer has 18,432 terms and the edge stream carries one edge per transfer, so even a scan without overhead would leave the figure near 0.26.

Tests
-----

``make bench-unit_edge`` runs the unit bench from a random initial state, with ``dv/checkers/bw_edge_checker.sv`` bound. Expected streams come from ``dv/units/edge/edgeorder.py``, an implementation of the window and ordering rules written from the interface specification, and are compared edge by edge, flag by flag and window by window.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_sliding_windows``
     - rows in three clusters, so windows slide over empty rows, at ``H`` of 1,024, 256 and 128
   * - ``test_gcn_layer``
     - a SUM_COEF layer with self loops on 1,500 vertices at flen_in 128 and 500
   * - ``test_empty_and_dedup``
     - a work unit with no edges (marker only), rows shared by 40 columns, multi-edges, SUM and MEAN
   * - ``test_hub_pieces``
     - three hubs cut into pieces, one with five edges from its own row
   * - ``test_faults``
     - ``ROW_RANGE``, ``ROW_ORDER`` and both ``SLICE`` ends with their addresses, the kill that follows, then another context
   * - ``test_throughput``, ``test_sparse_wide``
     - the figures above
   * - ``test_reset_mid_traffic``
     - reset with reads and windows in flight, the memory reset with it, a work unit taken in the first cycle after reset
   * - ``test_kill_in_flight``
     - two contexts killed with reads outstanding, one of them after error responses, while a third runs on, then every context idle with all 64 read credits back and the killed context reopened
   * - ``test_sampled``
     - sampled MEAN with self loops over 8 slots, a quarter of them empty and one vertex with none filled, then 64 slots over 40 rows so that rows repeat, then a filled slot at ``nv``

The checker fails a row sent twice in a window, an edge ahead of its window's rows or from a row not sent in its window, a run that is out of row order or ends inside a window, a self edge away from its own row, a marker without a work unit, a read across 128 bytes and a response queue overflow.

Not done
--------

* A hub piece of a sampled layer (possible only when ``WU_CAP`` is below ``samples + 1``) is sorted within the piece alone, so terms are not in row order across pieces.
* The rank of a sampled slot is computed in one cycle from 64 comparisons and a two-level count, likely the longest path of the unit. Neither unit has been timed by the project flow.
* The first term of the next column is decided from the column state RAM output, through the window compare and the ``H``-bit bitmap lookup, in one cycle. This path is longer than the one of a term inside a run and has not been timed either.
* The column pass of the next work unit does not overlap the windows of the current one. The column pass reads the rowidx and coef RAMs, which the windows read in nearly every cycle, so an overlap needs a second read port on both RAMs as well as a second column state RAM and a second set of head registers. In the port-utilization case the column passes take about one cycle in ten of the aggregation span, estimated from one cycle per column.
* The fetch of a slot starts only when the previous slot has issued all its reads, and at most 64 beats are outstanding, which covers about 0.37 beats per cycle at a 170-cycle round trip.
* The slot RAMs have depths that are not powers of two. Synthesis lint warns that a read could pass their end, which the addressing never does.
