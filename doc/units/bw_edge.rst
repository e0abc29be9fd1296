bw_edge
=======

The edge unit takes work units from ``bw_cmd``, reads their part of the CSC arrays into one of eight slots (``BW_EDGE_SLOTS``), checks it, and turns it into shard windows. For every window it sends the distinct source rows to ``bw_gather`` on ``m_row_*`` and the window's edges on ``m_edge_*``, in the summation order of the interface specification. The unit is built from ``bw_edge`` (slots, reads, response path and slot RAMs), ``bw_edge_rows`` (the row pass of single-window work units), ``bw_edge_queue`` (edge queue regions, releases, order queue and edge transfers) and ``bw_edge_scan`` (checks and windows), which contains ``bw_edge_start`` (the passes that start a work unit: ``bw_edge_flat``, the single-window pass with two ``bw_edge_beats`` windows over the colptr and selfcoef regions, ``bw_edge_init``, the column pass, and ``bw_edge_sort``, the sort of sampled columns), ``bw_edge_heads`` (column heads, smallest head and next column), ``bw_edge_column`` (column state RAM and the first term of the next column), ``bw_edge_run`` (the column being streamed), ``bw_edge_pick`` (the lanes of a run), ``bw_edge_dedup`` (distinct rows of a window) and ``bw_edge_out`` (row queue and row transfers). The rowidx and coef slot RAMs are ``bw_edge_pair`` wrappers, which keep even and odd beats in two banks so that a beat and the one after it are read in the same cycle.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``BW_EDGE_SLOTS`` is two to the power ``BW_EDGE_SLOT_W``, ``BW_EDGE_COLUMNS`` is a power of two of at least 32, and the slot regions hold ``BW_EDGE_COLUMNS / 16 + 8`` colptr beats, ``BW_WU_CAP_MAX / 16 + 8`` row-index beats, ``BW_WU_CAP_MAX / 32 + 8`` coefficient beats and ``BW_EDGE_COLUMNS / 32 + 8`` self beats. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

Slots and reads
---------------

A work unit is accepted while a slot is free and the order queue has room. Its info vector is kept in the slot, and the slot's context is the owner tag. Slots are read, scanned and sent in dispatch order, so both streams keep the order in which ``bw_cmd`` dispatched. A slot is held from dispatch until the marker of its work unit has been taken on ``m_edge_*``, because its edge queue region is tied to it.

For each slot the unit reads four ranges of the graph window through lane ``BW_RD_EDGE``, rowidx first so that the row pass can start early, then colptr, coef and selfcoef. A range is read as whole 64-byte beats, two beats at a time from an even beat and one beat otherwise, so no read crosses a 128-byte boundary. The beat range of each range is computed and registered in its first cycle, so a range costs one cycle before its first request, and an empty range two cycles.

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

The read tag holds the slot (bits 15..13, the upper ones zero with fewer slots), the range (bits 12..11) and the beat within the range (bits 10..0). Beats of both ports go into one queue per port, and the queue heads are written into four 512-bit RAMs, one per range, two beats per cycle when the heads belong to different ranges. A range never takes two beats in one cycle, so the even and odd banks of the rowidx and coef RAMs need one write port each. The eight slots take 512 beats each, which is the 256 KB edge buffer. At most 128 beats may be requested and not yet written, so neither 128-beat queue can overflow although the responses have no backpressure. A slot is ready for the scan when every requested beat is written.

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

The window height ``H`` follows the input-buffer geometry shared with ``bw_gather``. A row has ``L = flen_in * esize`` bytes and covers ``R = ceil(L / 64)`` beats. The slot stride ``S`` is ``R`` when ``L`` is a multiple of 64, because ``x_in`` is 128-byte aligned and such a row never straddles an extra beat, and ``R + 1`` otherwise. ``N`` is the largest power of two with ``N * S`` at most twice the input-buffer slots of ``bw_gather`` (``BW_GATHER_SLOTS``, 4,096), at most ``BW_GATHER_SLOTS``, and ``H = N / 2``. The deduplication bitmap has ``BW_GATHER_SLOTS / 2`` bits.

.. list-table::
   :header-rows: 1

   * - ``S``
     - 1 to 2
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

For example, 128 INT8 elements give ``S`` = 2 and ``H`` = 2,048, 500 give ``S`` = 9 and ``H`` = 256, and 1,024 BF16 elements give ``S`` = 32 and ``H`` = 128.

The scan first passes over the work unit's columns once. For each column it reads the column's edge range from colptr and the row and coefficient of its first edge, and writes the column's cursor, end, head row, head coefficient, self-edge flag and self coefficient into a state RAM of ``BW_EDGE_COLUMNS`` entries (1,024, the largest ``V_MAX``). It also keeps, in flops, the column's effective head: the row of its next real edge, or its own vertex while the self edge is still to come and lies below that row.

Each window then runs these steps:

1. The window starts at the smallest effective head over all columns, so empty rows are skipped (sliding). The minimum is taken in three registered steps: over groups of 4 heads, over groups of 32 heads, and over all of them, so it is ready three cycles after the step starts. This is how the first window of a work unit is found. For every later window it is the smaller of two values kept during the window before: the smallest head above that window's end, taken from the same tree while the window's columns are marked and ready three cycles later, and the smallest new head written by a column of that window when its run closed. If no column has a term left, the work unit ends.
2. The window covers ``start`` to ``start + H - 1``. Every column whose effective head lies in the window is marked in a 1,024-bit mask. Pulling the end back to the last row with an edge (shrinking) does not change which terms fall inside, so the unit does not compute it.
3. The marked columns are taken in ascending order through a two-level priority encoder. While a column's run streams, the state of the next marked column is read. The state holds the row and coefficient of the column's next edge, so the first term of a window's first column is sent from its state in ``S_COL``, in the cycle in which the rowidx RAM is read at the column's cursor. Sampled columns wait for that read instead.
4. A run takes up to four terms per cycle. The rowidx and coef RAMs return the beat that holds the cursor and the beat after it, so the next four edges of the column are always at hand. The run reads them at the beat of its cursor in every cycle and keeps the cursor's position within the two beats in a register, so the read address comes from flops and not from the lanes taken in the same cycle. A lane is taken while its edge lies in the column's range and the window, its row is below ``nv`` and not below the row of the lane before it. The self edge goes in front of the first real edge whose row is at or above its own vertex, and the real edges behind it move up one lane. A lane whose row fails a check stops the group, and the next cycle reports the fault on that edge as lane 0, so every edge ahead of the bad one is sent and none behind it. When the edge after the group lies past the window or the column has no edge left, and the self edge is not still due in the window, the run closes in the same cycle: the last lane gets ``run_last``, the column state and head are written back, and the next marked column starts in the next cycle with reads at its own cursor. If that group is the whole window, the window closes in the same cycle too and the next one opens. Otherwise the run closes in the next cycle, which also sends the first term of the next column from its state. When that run is the window's last, its close also closes the window with the held edges and opens the next window in the same cycle, once the minimum above the window is ready.
5. The rows of the lanes taken in a cycle are registered and deduplicated in the next cycle by ``bw_edge_dedup``. A row is new when its bit in an ``H``-bit bitmap of the window is clear and it differs from the row of every earlier lane of the same cycle. The single-window pass can take lanes from several columns in one cycle, so a repeated row need not sit in the neighbouring lane. New rows collect in a buffer of up to four, and whenever more than four are at hand the first four form a group. At least one row stays in the buffer until the window closes, and the close sends the rest as the window's last group, in two groups when more than four are left, so the last row of every window can carry the flag. A group is sorted in three compare-exchange layers, each followed by a register, and written to the row queues as consecutive items, the first of which is marked as the start of a group. Every row transfer but the last of a window carries four ascending rows. The bitmap is cleared when the window closes. The queues are written up to six cycles after the scan checks them, so the scan takes a group only while every row lane has room for eight more rows, and it holds its next group or close in the cycle in which the stage still owes the last group of a window.
6. At the end of the window the row transfer that holds the last row carries ``m_row_win_last``, and the last edge carries ``m_edge_win_last``.

Columns with no term in the window are not visited, so the cost of a window follows its terms and not the width of the work unit.

A sampled work unit has no colptr. Its column ``j`` owns slots ``j * samples`` to ``j * samples + samples - 1`` of the sidx block, which are in no particular order. In place of the column pass, the scan loads a column's slots into 64 registers, one per cycle, and then writes each slot into a 4,096-entry sorted RAM at its rank: the number of smaller values plus the number of equal values in earlier slots. The rank is a pipeline of three registers (the slot, eight group counts of eight comparisons each, and the write address and data), so the RAM takes its write address from flops. An empty slot (0xFFFFFFFF) ranks after every row, so the column's range ends after its filled slots, and a row repeated in several slots stays once per slot. The windows then read one row per cycle from the sorted RAM, so a sampled run takes one real edge per cycle (plus the self edge in the same cycle). The sort costs ``2 * samples + 5`` cycles per column.

The self edge of a hub uses a per-context flag, cleared by the first piece. A piece inserts the self edge when the flag is clear and either the vertex is at or below the row of the piece's last real edge or the piece is the last one, and then sets the flag.

Row and edge streams
--------------------

The scan hands over up to four rows and up to four edges per cycle, and the row pass (see `Row pass`_) hands over the rows of single-window units instead of the scan. Rows go to the row queue and on to ``bw_gather`` at once, so the row stream runs ahead of the edge stream. Edges go into the edge queue region of the work unit's own slot and wait there until their window is released. The row stream is held back only by ``m_row_ready``, that is by the free and unpinned input-buffer slots, fill entries and read credits of ``bw_gather``, and by free edge-buffer slots. It is never held back by queued edges, because a region holds every term a work unit can have.

Row queue
~~~~~~~~~

Row ``k`` of the stream is kept in lane ``k mod 4`` of four queues of 512 rows, so four neighbouring rows can be written and read in one cycle. A row transfer is formed from up to four queue heads into a transfer register and carries ``m_row_count`` rows. It stops after a row with ``win_last`` and before the first row of the next group. Each group is sorted, so the rows of a transfer are distinct and ascending and belong to one window, and a transfer holds four rows except at the end of a window. The rows of a work unit end with an internal end item, which is dropped when it reaches lane 0 of the queue heads and moves ``m_row_info`` to the next work unit. When the end item of a work unit that was not dropped is dropped there, ``m_rows_valid`` is asserted for that cycle with the work unit's info on ``m_rows_info``, so ``bw_cmd`` learns that the unit's row stream has finished. A marker that is not dropped is loaded only after that report, which holds back the marker of a work unit with no window until the rows queued ahead of its end item have been taken. Those rows belong to work units dispatched earlier, whose edges come ahead of the marker anyway, so the wait cannot close a loop through ``bw_gather``. The row info comes from a 4-entry queue written when the scan takes a work unit.

Edge queue regions
~~~~~~~~~~~~~~~~~~

The edge queue (``bw_edge_queue``) has one region of 4,096 items per edge-buffer slot. Item ``k`` of a region is kept in lane ``k mod 4`` of four RAMs of 8,192 x 56 bits behind ``bw_ram_1r1w``, at address ``slot * 1024 + k / 4``, so four neighbouring items of one region can be written and read in one cycle. ``bw_cmd`` never dispatches more than 4,096 terms in a work unit (``WU_CAP`` is at most 4,096 and self edges count), so a region never fills, and the checker fails a write past its end. The marker is not an item. It is sent when the region's read pointer reaches its write pointer after the scan has finished the work unit.

.. list-table::
   :header-rows: 1

   * - Per slot, in flops
     - Width
     - Meaning
   * - write pointer
     - 13
     - items written by the scan
   * - released pointer
     - 13
     - items whose window's rows have all been taken
   * - read pointer
     - 13
     - items loaded into the edge transfer register
   * - scan done
     - 1
     - the scan has finished the work unit, so the marker follows the last item

A window's edges are released as soon as the last row of that window has been taken on ``m_row_*``. When the scan closes a window it pushes a release entry (slot, order queue entry, write pointer after the window's last edge) into a 32-entry queue. A ``win_last`` row transfer pops the oldest entry when it is loaded into the row transfer register, or when it is dropped at the queue head (see `Kill`_). A loaded entry waits beside the transfer in a one-entry register and moves its slot's released pointer when the transfer is taken, unless its order queue entry has been dropped by then. The scan waits while the release queue is full. Rows and release entries are pushed in the same order, so each ``win_last`` row transfer meets the entry of its own window.

Releasing each window on its rows, and not each work unit on all of its rows, is needed to avoid a deadlock. At flen_in 500 (``H`` = 256) a work unit with sources over rows 0 to 767 has three windows, and the third window's rows map onto the input-buffer slots of the first window's rows, which stay pinned until the first window's edges have been read. If the edges waited for the whole work unit's rows, the third window's rows could never be taken.

The output stage reads the region of the oldest slot in dispatch order. An edge transfer is formed from up to four released items of that region into a transfer register, which is loaded only while it is empty or taken, so a transfer on ``m_edge_*`` never changes while it waits. The RAM read takes a cycle, so the stage keeps the next four items of the region in a prefetch register. A transfer holds up to four consecutive edges and stops after an edge with ``win_last``, so it never spans two windows or two work units. When the region is empty and the scan is done, the marker is loaded alone with ``m_edge_count`` 0, and the slot is freed when the marker is taken. ``m_edge_info`` is the info of the slot whose items the transfer register holds, so a slot stays allocated from dispatch until its marker is taken.

Kill
~~~~

A kill of context ``c`` frees the queued edges of every slot of ``c`` in the next cycle: the region's pointers are cleared, its order queue entry is marked as dropped, and the slot is freed. Two slots wait a little longer. The slot under scan is freed when the scan has left the work unit, within a few cycles. The scan takes the kill one cycle after ``ctx_kill`` rises, because the input comes late in the cycle from another unit, and the edges it still pushes in that cycle are dropped at the edge queue by the kill itself. A slot whose items the edge transfer register holds stays allocated until that transfer is taken, so that the transfer and its ``m_edge_info`` do not change while they wait, and ``bw_gather`` drops it.

That transfer can end inside a run or a window, because a run may span many transfers. The rest of the run is not sent, and the work unit's dropped marker follows the cut transfer directly on ``m_edge_*``. The cut run never reaches ``bw_agg``, because ``bw_gather`` drops the cut transfer (its context is still killed while the transfer keeps the context busy here) and drops the marker. The next work unit then starts its first run with ``run_first`` as usual.

Rows of a dropped work unit are dropped at the head of the row queue, up to four per cycle and never across the end of a work unit, and are not sent. The row queue knows a row's work unit from its row info, which holds the order queue entry, so rows left in the queue by a killed context are still dropped after the context has been reopened. A row transfer that is already in the row transfer register stays until it is taken, because ``bw_gather`` takes a killed context's rows without a lookup. Each order queue entry counts the windows it owes ``bw_gather``: one more when a ``win_last`` row transfer of the work unit is loaded into the row transfer register (shown), one less when a ``win_last`` edge transfer of the work unit is loaded into the edge transfer register. A dropped ``win_last`` row pops its release entry, moves no pointer and counts nothing.

A release entry of a dropped work unit never moves a pointer, even when its slot already belongs to another work unit. An order queue entry leaves the queue only after every row of its work unit has left the row queue and the row transfer register, so no release entry can name an entry that has been taken again.

When the output stage reaches a dropped entry, it waits until the work unit's rows have left the row queue and the row transfer register (its end item has passed the head, or the scan never took the work unit), and then loads a marker with ``m_edge_drop`` set and ``m_edge_windows`` equal to the windows the entry owes. That marker's ``m_edge_info`` holds only the context, with every other field zero. ``bw_gather`` retires that many windows when its row stage has reached them, and otherwise drops the marker, whether or not ``ctx_kill`` is still high (the context may have been reopened by then). Every dispatched work unit therefore ends with exactly one marker on ``m_edge_*``, dropped or not, and every window that ``bw_gather`` counted on the row stream is retired by a ``win_last`` edge transfer or by a dropped marker. A window whose rows were only partly taken before the kill owes nothing, and ``bw_gather`` counts those rows with the next window it sees.

``idle[c]`` is low while a slot, the scan, the deduplication stage or a transfer register holds work of context ``c``, while the row queue holds rows of a live work unit of ``c``, and while either response queue holds a beat of ``c`` (the queues count their beats per context, so another context's reads keep no one busy). A slot whose edges or marker are shown on ``m_edge_*`` stays allocated, and so keeps its context busy, until that transfer is taken. A dropped entry and the rows of a dropped work unit hold no data for anyone and do not keep the context busy: the per-context row count is cleared by the kill and counts neither rows pushed while the kill is high nor dropped rows that leave. In the case of the design review (finding R2-3, 7,190 edges of the killed context queued behind another context's), the edges are gone one cycle after the kill, and the context shows idle once the scan has left its work unit (``test_kill_queued``, ``test_kill_rows_queued``: 3 and 5 cycles). A killed context's transfer that is shown on ``m_row_*`` or ``m_edge_*`` still keeps it busy until ``bw_gather`` takes it.

Order queue
~~~~~~~~~~~

Slots are taken by the scan and by the output stage in dispatch order, kept in a 16-entry queue in flops. Each entry holds the slot, a drop flag, the context, a rows-done flag and the windows owed (13 bits). It has twice as many entries as there are slots, because a drop entry can wait behind another context's edges after its slot has been freed and taken again. A work unit is accepted while a slot is free and the order queue has room.

Transfer fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field (lane ``i``)
     - Value
   * - ``dst``
     - ``v - IV_BASE``
   * - ``coef``
     - real edge: ``coef[e]`` under SUM_COEF, else 0. Self edge: ``selfcoef[v]`` under SUM_COEF, ``self_weight`` under SUM, else 0
   * - ``run_first``, ``run_last``
     - first and last term of the column in this window
   * - ``dst_first``, ``dst_last``
     - first and last term of the column in the work unit
   * - ``win_last`` (one per transfer)
     - the transfer's last edge is the last term of the window
   * - ``marker``
     - the transfer ends a work unit and holds no edge, and every lane field is zero
   * - ``drop`` (marker only)
     - the work unit was dropped by a kill
   * - ``windows`` (13 bits, dropped marker only)
     - windows of the work unit whose ``win_last`` row transfer was taken and whose ``win_last`` edge transfer will not be sent, zero on every other transfer

Lookahead on the target graph
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target graph of the requirements (2,048 vertices of average in-degree 8 with self loops, INT8 flen_in 128) has 18,432 terms. ``V_MAX`` is 1,024, so the layer has two intervals of about 9,200 terms, each cut into about three work units of up to 4,096 terms. A 128-byte row gives ``S`` = 2 and ``H`` = 2,048, so all sources fit one window and every work unit is one window.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - windows per work unit
     - 1
   * - edge queue items per slot
     - up to 4,096 (1,024 per lane RAM)
   * - distinct rows of a work unit of 4,096 terms
     - about 1,770 (``2048 * (1 - e^-2)``), 443 row transfers
   * - distinct rows of an interval
     - about 2,025, so about 4,050 row fetches of 2 beats in the layer
   * - beats read by the layer
     - about 9,800 (in the probe below 8,118 feature beats, 1,431 graph beats and 264 weight beats)
   * - aggregation cycles at 85% of both ports
     - about 5,600, so rows must be requested at close to one per cycle
   * - beats in flight at that rate
     - about 350 over a 175-cycle round trip

Because a work unit is one window, its edges wait until all of its roughly 1,770 rows have been taken. To keep the ports busy while the engine works through an interval (about 9,200 terms), the rows of the next interval (about 2,025 misses, as many cycles at one row per cycle) must be requested during it. The edge unit only sees dispatched work units, so how far ahead the rows can run is set by the in-flight limit of ``bw_cmd`` (see `Row pass`_ for the dispatch times on this layer).

Edge queue memory
~~~~~~~~~~~~~~~~~

The four lane RAMs hold 8 x 4,096 items of 56 bits, 1,835,008 bits (224 KB), against 233,472 bits for the four 1,024-item queues they replace. This is the price of freeing a region in one cycle with no list of blocks. A shared pool of 256-item blocks with a per-slot block mask, freed by one OR into a free mask, would bound the queue by the lookahead (about 12,300 items, 84 KB) and is the change to make if the area is needed back.

Row pass
--------

A work unit that takes the single-window pass (not a hub piece, not sampled, ``nv`` at most ``H``) gets its rows from a row pass of its own, ``bw_edge_rows``, and not from the scan. The scan then makes only the edges of that unit. Other work units keep the rows of the scan, as described above.

Design
~~~~~~

The row pass takes work units in dispatch order with its own pointer into the order queue. The fetch reads a unit's rowidx range first, and the row pass starts the unit as soon as that range is known. It reads the unit's rowidx beats in order, one beat of 16 indices per cycle, each as soon as it has been written, from a copy of the rowidx slot RAM that the response path writes together with the scan's copy. A written bit per rowidx beat of every slot (2,112 flip-flops) tells which beats are there, because beats return in any order. It then takes the unit's own vertices as self rows, 16 per cycle, when the layer has ``self_loop``. Indices outside the unit's edge range in the first and last beat are masked. The row pass does not wait for the colptr, coef and selfcoef beats, so on a resident unit it ends a few cycles after the unit's last rowidx beat arrives.

Each aggregation-buffer half has a claims bitmap of ``BW_GATHER_SLOTS / 2`` bits in flops, one bit per row (every row of such a layer lies below ``H``). A row whose bit is set was sent to ``bw_gather`` by an earlier work unit of the same interval and is not sent again. An index that equals an index of a lower lane of the same beat is dropped as well. Every other row is new: its bit is set and it goes to the row queue. The first row of a work unit in storage order (its first real edge, or its first vertex when it has no edge) is always sent, even when its bit is set, so that every window with a term has a row that carries ``win_last``. A beat is checked against the bitmap as it stands after the previous beat's bits have been set, so a row repeated across two beats is sent once.

The bitmap of a half is cleared when the row queue's turn reaches a work unit with ``IV_FIRST`` on that half, whatever makes that unit's rows (the row pass, or the scan for a hub piece or a sampled unit), and at reset. Past a unit dropped by a kill both bitmaps are cleared, because the dropped entry may name a slot that already holds another unit's info. A clear that comes too often only costs reuse. The work units of one interval are consecutive in dispatch order, so no other unit's rows come between them.

New rows leave in lane order, four per cycle. Fewer than four wait for the next beat, so every row transfer of a window but its last carries four rows. Each group is sorted by a compare-exchange network and written to the row queue as one group, so every row transfer carries one to four ascending rows. The last group of a unit is held until the pass ends, and then goes out with ``win_last`` on its last row, followed by the unit's end item. A beat with ``k`` new rows therefore takes about ``max(1, k / 4)`` cycles.

A skipped row is not claimed again by the later window in ``bw_gather``, so nothing pins its slot for that window. That is safe because of the keep rule of ``bw_gather``: while a half holds an interval of a layer with ``nv`` at most ``H``, a miss of the other half never takes one of its valid slots. The rows of such an interval lie in slots that only that interval maps to, so the slot of a skipped row keeps its row until the interval retires, its owner is killed, the geometry changes or the block is reset, and in the last three cases the work unit that needs it is dropped or has retired.

Commit point
~~~~~~~~~~~~

Every slot claim (a fill or a pinning hit) is made in ``bw_gather`` in the order of the row stream, which is the global order of windows across all contexts. The row queue is the commit point. The row pass writes rows only for the oldest work unit whose rows are not yet all queued, and the scan writes the rows of a windowed unit only when that unit is the oldest one. A unit that the row pass owns is passed over by the scan's row outputs (rows, row info, release entry and end item), and the row pass waits at a windowed unit until the scan has queued that unit's end item. A younger window therefore never claims a slot ahead of an older window that still needs it (design review, R3P-1). The lookahead comes from the rate: the row pass checks resident rows at 16 indices per cycle, four times the scan's rate, so it stays ahead of the row transfers, and the queue of 2,048 rows holds the rows of the next units while ``bw_gather`` works through the misses of the current one.

One row pass engine is enough. On the target graph a unit whose rows are resident takes about 270 cycles in the row pass, and the graph fetch of the next unit takes about 500, so a second engine would have no unit to start. The row pass and the edge scan of one unit do run at the same time.

Release and kill
~~~~~~~~~~~~~~~~

The row pass pushes the release entry of its unit's single window in the cycle in which it writes the group with ``win_last``, never for a unit it leaves on a kill and never for a unit with no term, which has no window. The entry carries a flag that releases the whole region, so the window's edges leave as the scan writes them once the ``win_last`` row transfer has been taken. The marker follows the last edge as before.

A row index at or above ``nv`` stops the row pass before that row is queued. The scan reports the fault when it reaches the same index, and the kill that follows drops the unit. A kill of the unit's context makes the row pass leave the unit in the next cycle, push its end item and go on with the next unit. Rows already queued are dropped at the queue head as before, and ``m_edge_windows`` of the dropped marker counts the window only if its ``win_last`` row transfer was shown. A unit of a killed context that the row pass has not reached is skipped, as the scan skips dropped entries.

The row pass waits while a row queue lane has fewer than eight free entries, the release queue is full or the row info queue is full. None of these waits for edges or for ``bw_gather``'s slots. The scan writes no row, release entry or end item for a unit that the row pass owns, so the edges and the marker of such a unit never wait for row queue space, the release queue or the dedup stage. This matters because the row pass runs ahead of the scan and can fill the row queue with a younger unit's rows, and at a geometry change ``bw_gather`` holds those rows until every older window has retired. If the older unit's last edges waited for row queue space, that window could never retire and the three would wait on each other (design review, E7, ``test_row_pass_geometry_change``).

Target case
~~~~~~~~~~~

The figures of the design before the row pass come from a probe of ``top_targets.test_port_utilization`` (dispatch, end of row pass and marker of every work unit, and the decision register of every tag bank of ``bw_gather``). The target is the requirement's 85% of the measure of the interface specification. This build reads 9,813 beats in the span, so the span must be at most 9,813 / 1.7 = 5,772 cycles. The bw_cmd page works with 9,509 beats, the count of an earlier build, which gives 5,594 cycles.

.. list-table::
   :header-rows: 1

   * - Unit
     - Dispatched
     - Row pass ends
     - Marker
   * - 1
     - 1,252
     - 3,952
     - 5,169
   * - 2
     - 2,065
     - 4,455
     - 6,376
   * - 3
     - 4,459
     - 5,012
     - 6,682
   * - 4 (second interval)
     - 4,583
     - 7,253
     - 8,505
   * - 5
     - 6,694
     - 8,654
     - 9,858
   * - 6
     - 8,515
     - 9,066
     - 10,158

Feature beats run from cycle 2,178 to 9,224 (69.6%). No row of either interval waited on a pinned slot: the half offset of ``bw_gather`` puts the two intervals of this layer (``nv`` = ``H`` = 2,048) in disjoint slots, so separate slot sets are not needed here. The ports idle in two spans. From about 4,250 to 5,250 the rows of unit 2 drain and units 3 and 4 are fetched. From 7,250 to 9,224 units 5 and 6, whose rows are mostly resident, are scanned at four terms per cycle, and unit 6 is dispatched only when unit 4 retires.

Dispatches of units 3 to 6 follow the in-flight limit of ``bw_cmd`` (two units owing 4,096 cycles or more), which counts a unit at half once its row pass has ended. With the row pass the figures move as follows:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - rowidx beats per unit of 4,095 terms
     - 228 for 3,640 edges, plus 29 cycles of self rows for 455 vertices
   * - row pass of unit 1 (about 1,770 new rows)
     - about 512 cycles at about seven new rows per beat, bound in the end by the misses of ``bw_gather`` at about one row per cycle (1,770 cycles)
   * - row pass of units 2 and 5 (about 240 new rows)
     - about 270 cycles, against about 1,024 in the scan
   * - row pass of units 3 and 6 (about 1,000 terms, 50 new rows)
     - about 70 cycles
   * - rows queued at most
     - 2,048, the row queue
   * - feature beats in flight
     - up to 384, the read credits of ``bw_gather``
   * - slots and pins
     - 2,048 per interval, no pinned miss
   * - end of row pass of unit 2
     - about 4,010 (4,455 before), so unit 3 is dispatched about 450 cycles earlier
   * - start of the misses of unit 4
     - about 4,900 (5,250 before), with its first rowidx beats
   * - end of row pass of unit 5, dispatch of unit 6
     - a few cycles after unit 5's last rowidx beat arrives
   * - last feature beat
     - with a pass that waits for all of a unit's rowidx beats, about 7,950 to 8,050, span about 5,770 to 5,870 (84% to 85%)

The first build of the row pass waited for all of a unit's rowidx beats, and the estimate for it landed at the target with no margin, because unit 5 cannot be dispatched before the first interval has retired (about 6,700 on this layer), since units 4 and 5 together owe more than the limit until unit 4's row pass has ended. After that dispatch the tail is a chain that the row pass does not shorten: unit 5's rowidx fetch (228 beats, about 475 cycles), its row pass (about 260), unit 6's dispatch and fetch (about 250), its row pass (about 70) and a last round trip (175), about 1,200 cycles that carry about 950 beats. The routes that would close the gap lie outside this unit: fetching the graph and making the row pass of the next interval's units before they are dispatched, or leaving the next interval's first unit out of the in-flight limit until its rows are requested.

That build measured 83.0% (``make bench-top_targets``, 9,842 beats over 5,928 cycles). Reading each rowidx beat as it is written takes the chain's row passes (about 260 and 70 cycles) off it, and ``make bench-top_targets`` now measures 88.4% (10,020 beats over 5,667 cycles, ``test_port_utilization``), with 57.2% at flen_in 16 (``test_port_utilization_flen_16``, 49.4% with the first build, 41.5% before the row pass). The other measured figures are given under `Throughput`_.

Cost
~~~~

The row pass adds a copy of the rowidx slot RAM (8 x 264 beats of 512 bits, 1,081,344 bits, behind ``bw_ram_1r1w``), a written bit per beat of that RAM, two claims bitmaps of 2,048 bits in flops with 16 lookups and up to 16 sets per cycle, a stage of 16 rows, a held group and three left-over rows. The lookup goes from the RAM's read register through the range mask, the ``nv`` check, the compares of every lane pair and a 2,048-to-1 select into the stage register in one cycle. It has not been synthesized, so its timing at 425 MHz is unmeasured.

Dense work units
----------------

In the windowed scan a run takes at most the rest of one column in a cycle, so a column of nine terms costs three cycles where four terms per cycle would take 2.25, and the column pass costs one cycle per column before the first window. On the dense case of ``test_window_rate`` the windowed scan therefore stays below three terms per cycle. A work unit whose rows all fall in one window skips the windowed scan and takes the single-window pass.

Single-window pass
~~~~~~~~~~~~~~~~~~

The scan takes this pass for a work unit that is neither a hub piece nor sampled when ``nv`` is at most ``H``. A window starts at or above row 0, and every row that passes the ``ROW_RANGE`` check lies below ``nv``, so every term of such a work unit lies in its first window, and in that window every column's run is the whole column. The window's edges are then the rowidx region in storage order with the self edges inserted, and the pass needs no column pass, no smallest head and no mask. It runs these steps:

1. It reads the colptr beat that holds entry ``NUM_VERTEX`` and checks it, then reads the colptr and selfcoef regions through two ``bw_edge_beats`` windows. Each window keeps two beats at hand and fetches the third ahead, so entries ``j`` to ``j + 5`` of colptr and ``j`` to ``j + 3`` of selfcoef are always at hand for the current column ``j``. The first entry is checked once the window holds it. A ``SLICE`` fault of the first entry is reported ahead of one of the last entry, and no term is taken before both have passed.
2. Each cycle walks four steps through the terms in storage order across column boundaries. A step takes the self edge when it is due (no real edge is left in the column, or the next real row is at or above the vertex), and otherwise the next real edge. It passes over an empty column instead when there is no term left in it. As soon as a step takes a column's last term, the next step starts on the next column, so a cycle covers at most four columns. ``run_first`` and ``dst_first`` mark a column's first term and ``run_last`` and ``dst_last`` its last.
3. A real edge must have a row below ``nv`` and not below the previous real row of its column. A step that fails stops the group, and the fault is reported when the failing edge reaches the first step, so every edge ahead of it is sent and none behind it.
4. The group of a cycle is held for one cycle and pushed when the next group is taken. After the last column the held group is pushed with ``win_last`` on its last edge, and the rows are closed on the same cycle. A kill closes the window with the held group, as in ``S_ABORT`` of the windowed scan.

The rows and edges leave in the order of the windowed scan, because in a single window the windowed scan also takes whole columns in ascending order. The faults are reported at the same elements, except where a work unit holds several bad elements. The windowed scan checks every column's first row in its column pass before any window, while this pass finds them in storage order, and the interface specification only asks that colptr and rowidx be checked as they stream. A colptr slice that decreases inside the work unit, which ``bw_cmd`` faults with ``COLPTR``, gives columns that start where the previous column ended, so every edge of the work unit is still read once and the pass ends.

The single-window pass reads one rowidx pair and one coef pair per cycle, a colptr beat at most every four cycles and a selfcoef beat at most every eight. The pairs are read at the beat of the cursor in every cycle of the pass, and a register keeps the cursor's position within the two beats. The cursor moves at most four terms per cycle, so the two beats read in one cycle still hold the cursor and the four terms after it in the next, and the read address comes from flops. The four steps select among comparisons made at once: every candidate row against ``nv``, against the row before it and against the vertex of every column, and the cursor against the end of every column. The column, edge and group positions are one-hot within the steps, and the column ends take the largest bound so far from pairwise compares. The ``bw_edge_beats`` windows keep their beats in a ring, so a shift only moves the head, and they fetch ahead without regard to the shift of the same cycle, which costs a refill cycle after a shift that the pass never needs sooner than four cycles later.

A work unit with ``nv`` above ``H`` whose rows still fall in one window keeps the windowed scan. Keeping the smallest and largest row index of each slot in the response path would let the pass take it as well. That is not built, because every dense case measured here has ``nv`` at most ``H``.

Column pass overlap
~~~~~~~~~~~~~~~~~~~

A work unit with several windows keeps the column pass. The plan below runs it while the previous work unit's windows run, so that its cost is hidden. It is not built.

* The column state RAM and the 1,024 head registers are doubled. The column pass writes the set that the scan does not use, and the sets swap when the scan takes the next work unit.
* The rowidx and coef slot RAMs are split into two RAMs by slot parity, and the allocator takes the lowest free slot whose parity differs from the previous dispatch when there is one. The column pass then reads the other parity's RAMs while the runs read their own. When both slots have the same parity the column pass waits for the windows.
* The colptr and selfcoef RAMs are read by the column pass and the single-window pass, which never run at once.

The doubled head registers add 25,600 flip-flops, and the parity split adds no RAM bits.

The plan has two more rules that the kill and fault rules of `Kill`_ need. A unit in the column pass has not been taken by the scan, so its row info entry and its end item must wait until the scan takes it, or a drop of that unit would leave the row stream without the end item that moves ``m_row_info`` on. A kill of its context must free its slot in the next cycle, as for a queued slot, and the column pass must leave it at once. If the slot stayed held until the current unit's windows ended, a killed context could stay busy for the whole of another context's sparse unit (about 6,200 cycles at ``H`` = 2,048), far past the abort bound of 1,500 cycles. A fault found by the column pass is reported at once.

Target cases
~~~~~~~~~~~~

The rate tests check the figures below, which are counted from the graphs that the tests build. The cycles measured by ``make bench-unit_edge`` are given under `Throughput`_. The memory is a fixed 170-cycle round trip with at most 128 graph beats in flight, so a slot of ``B`` beats is fetched in about ``B / 0.75`` cycles.

.. list-table::
   :header-rows: 1

   * - Figure
     - Dense (``test_dense_rate``)
     - Sparse, ``H`` = 2,048 (``test_sparse_port_rate``)
     - Sparse, ``H`` = 128 (``test_sparse_port_rate``)
   * - work units, terms
     - 4 after the first marker, 14,028 terms (4,089 to 4,096 each)
     - 4, 4,096 terms each
     - 4, 4,096 terms each
   * - columns per work unit
     - 453 to 479, about nine terms each with the self edge
     - 1,024 of four terms
     - 1,024 of four terms
   * - windows
     - 1 per work unit
     - 1,821 in all, 8.97 column runs and 8.98 rows each
     - 10,989 in all, 1.49 column runs and rows each
   * - distinct rows
     - about 1,780 per work unit
     - 16,356
     - 16,351
   * - graph beats per work unit
     - 386 (colptr 30, rowidx 228, coef 114, selfcoef 15), fetched in about 515 cycles
     - 449 (colptr 65, rowidx 256, coef 128), about 600 cycles
     - the same
   * - RAM reads per cycle in the scan
     - one rowidx pair and one coef pair, a colptr beat every 16 columns and a selfcoef beat every 32
     - in the column pass a colptr entry and a rowidx and coef beat per column, in the windows a column state and a rowidx and coef pair per column run
     - the same
   * - cycles per window opening
     - about 8 per work unit (entry, two colptr checks, window fill, close, marker)
     - three (mask, first column, close), and the 1,027-cycle column pass of each work unit
     - the same
   * - entries in flight
     - one held group of four edges, up to 24 rows in the row grouping, 1,780 rows and 4,096 edges per work unit in the queues
     - one column state read ahead, up to 24 rows in the row grouping
     - the same
   * - limit
     - ``terms / 4 + 12`` per work unit, 3,555 cycles between the first and last marker
     - 1.0 rows per cycle, 16,356 cycles from the first row transfer to the last
     - 0.0625 rows per cycle, 261,616 cycles

On the dense case the scan needs 1,024 cycles for a work unit of 4,096 terms and the fetch of the next slot about 515, so the fetch runs ahead, and the edges of one work unit leave while the scan runs the next. Between markers the bound is therefore ``ceil(terms / 4)`` plus about eight cycles of entry and close per work unit, about 3,540 cycles against the limit of 3,555.

On the sparse case at ``H`` = 2,048 the port rate leaves 8.98 cycles per window for 8.97 column runs. The windowed scan takes one cycle per run, three cycles per window for its opening and close, and the column pass, so it needs about ``4 * 1,027 + 1,821 * 3 + 16,332`` = 25,903 cycles (24,942 measured, as some windows close with their only group). Hiding the column pass would leave 21,795 cycles (0.75 rows per cycle), and one cycle per window for the opening and close would leave 18,153 (0.90). The target needs more than one column run per cycle, which the column heads cannot give. Sorting each work unit's edges by source row as they load would make each window a contiguous range of the sorted edges, taken at four per cycle. There the bound is the row stream, three transfers per window of nine rows, about 5,460 cycles or 3.0 rows per cycle.

Module split
~~~~~~~~~~~~

The column entry is one register load in ``bw_edge_run``, which loads the column registers from the column state and sets the rowidx, coef and sorted read addresses to the entered column's cursor. It has two causes. ``take_first`` enters the column with its first term sent from the state, in ``S_COL`` and when a run ends without a term. ``enter_column`` enters it without a term, in ``S_COL`` of a sampled column or while the output has no room, when a run closes with its end visible, and when a run closes in the cycle after its last group without sending the next column's first term. The scan is split along its pipeline into ``bw_edge_scan`` (work-unit and window control: hub, column pass and sort start, smallest head, mask, window close, marker, fault and abort) and ``bw_edge_run`` (the column being streamed: its registers, column entry, lane pick, the checks of a run, the read addresses and the pushes to the output stage). The scan states stay in ``bw_edge_scan``, which passes them to ``bw_edge_run`` as one flag per state. The passes that run before the windows (the column pass, the sort and the single-window pass) sit in ``bw_edge_start``, which selects their reads, column state and head writes and reports one fault and one done signal for the pass in progress.

Scan states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Action
   * - ``S_IDLE``
     - take the oldest ready slot, a unit that does not take the row pass only in its turn in the row queue
   * - ``S_HUB``, ``S_HUB2``
     - hub piece: read the last row and decide the self edge
   * - ``S_SORT``
     - sampled: load a column's slots, write them at their ranks, write its state
   * - ``S_FLAT``
     - single-window pass of a work unit with ``nv`` at most ``H``
   * - ``S_INIT``
     - one pass over the columns, one column per cycle
   * - ``S_MIN1`` to ``S_MIN4``
     - find the smallest effective head and open the first window of the work unit there
   * - ``S_MASK``, ``S_FIRST``
     - mark the window's columns, read the first column state
   * - ``S_COL``, ``S_EDGE``
     - send the first term of the first marked column, stream the runs of the marked columns, and close the window in the cycle of a last run that ends without a term
   * - ``S_WEND``
     - close the window after a last run whose end was seen in its last group, release its edges and open the next window (not earlier than three cycles after the mask, when the minimum above the window is ready)
   * - ``S_MARK``
     - end the work unit's rows and mark its region done, so the output stage sends the marker after its last edge
   * - ``S_FAULT``
     - wait for the kill after a fault
   * - ``S_ABORT``
     - end the work unit's rows with an end item, which the row queue drops, and leave the slot to the edge queue, which frees it

Throughput
----------

Every figure below comes from ``make bench-unit_edge`` with a fixed 170-cycle memory and at most 128 graph beats in flight.

Within a window, edges leave at four per cycle: every transfer but the last of a window carries four edges, and transfers follow each other without a gap. ``test_window_rate`` fails if a window without backpressure takes more transfers than ``ceil(terms / 4)`` or more cycles than transfers.

Over a work unit, the cost is set by these parts:

.. list-table::
   :header-rows: 1

   * - Part
     - Cost
   * - start of a work unit
     - single-window pass: about eight cycles with its close and marker. Windowed scan: the column pass, one cycle per column plus a few, which does not overlap the previous work unit, and four cycles for the first smallest head
   * - start of a window
     - two cycles (mask, first column) before the first term, which is sent from the column state, and one to close the window, which is the cycle in which the last run sees its end unless that end was seen in the run's last group
   * - run of a column
     - single-window pass: four terms per cycle across columns. Windowed scan: one cycle per four terms, and one more when its end is not visible in its last group
   * - rows
     - one transfer of up to four rows per cycle on ``m_row_*``, and a window's edges wait for its last row
   * - edges
     - one transfer of up to four released edges per cycle on ``m_edge_*``, independent of the scan

On dense work units the terms are the bound, at four per cycle. On sparse work units the window starts and the column runs are the bound.

.. list-table::
   :header-rows: 1

   * - Case (test)
     - Result
   * - 2,048 vertices, 0 to 16 in-edges each, self loops, INT8 flen_in 128, ``H`` = 2,048, five work units (``test_window_rate``, ready sinks)
     - 18,123 terms and 8,294 window rows in 6,298 cycles, 4.00 terms per cycle inside windows, 0.25 cycles per term from the first to the last marker, 4.00 rows per row transfer
   * - the same with both output streams ready 80% of cycles
     - 7,447 cycles, 3.18 terms per cycle inside windows, 0.32 cycles per term between markers, 4.00 rows per row transfer
   * - the same layer from the first marker to the last, ready sinks (``test_dense_rate``)
     - 14,028 terms of four work units in 3,537 cycles, 3.97 terms per cycle, against a limit of 3,555 cycles
   * - 2,048 vertices, 0 to 8 in-edges each, flen_in 128 (``test_throughput``)
     - 10,093 terms in 4,273 cycles, 0.42 cycles per term
   * - the same at flen_in 500, ``H`` = 256
     - 10,411 cycles, 1.03 cycles per term
   * - 1,024 columns of degree 4 over 2^20 rows, BF16 flen_in 1,024, ``H`` = 128, 2,758 windows (``test_sparse_wide``)
     - 14,172 cycles, 3.46 cycles per term, of which the scan spends 1,027 in the column pass, 5,522 in opening and closing windows and 6,852 in runs
   * - the same, from the first edge to the marker (``test_sparse_rate``)
     - 1,806 cycles to the first edge, then 12,366 cycles against a limit of 1,126, a known failure
   * - four such work units at ``H`` = 128, rows sent (``test_sparse_port_rate``)
     - 16,351 rows in 10,989 windows over 52,450 cycles, 0.312 rows per cycle against the port rate of 0.0625
   * - the same at ``H`` = 2,048, INT8 flen_in 128
     - 16,356 rows in 1,821 windows over 24,942 cycles, 0.656 rows per cycle against the port rate of 1.0, a known failure
   * - three work units of up to 4,096 terms with ``m_edge_ready`` held low (``test_rows_ahead``)
     - all 5,342 rows taken in 5,440 cycles before any edge
   * - a context killed with 3,055 edges queued behind another context's (``test_kill_queued``)
     - context idle 3 cycles after the kill
   * - row pass of two units of 3,640 edges and 455 self rows whose rows an earlier unit of the interval sent, 258 beats each (``test_row_pass_rate``, limit 1.1 cycles per beat plus 16)
     - 264 and 265 cycles from the previous unit's row-pass report

``test_window_rate`` fails above 0.5 cycles per term between the markers without backpressure, and when a window without backpressure takes more row transfers than ``ceil(rows / 4)``. ``test_sparse_rate`` asks for 4,096 terms in ``4096 / 4`` cycles plus a tenth after the first edge. The unit misses it by a factor of 11, because each window costs three to five cycles and this case has 2,758 windows of one or two terms. Note that no design can meet this limit under the interface specification: a transfer on either stream never holds two windows, so 2,758 windows need at least 2,758 edge transfers and as many cycles.

Rate against the ports
~~~~~~~~~~~~~~~~~~~~~~

On sparse work units nearly every term brings a row that misses in ``bw_gather``, so the edge unit must send distinct rows at least as fast as the two ports can fetch them. Both ports together carry two beats per cycle, so with rows of ``S`` beats the edge unit must keep ``2 / S`` rows per cycle on ``m_row_*``: 1.0 rows per cycle at ``H`` = 2,048 (``S`` = 2, flen_in 128 INT8) and 0.0625 at ``H`` = 128 (``S`` = 32, flen_in 1,024 BF16). ``test_sparse_port_rate`` runs four work units of 1,024 columns of degree 4 over 2^20 rows at both heights, with ready sinks and a fixed 170-cycle memory, and fails when the rows sent over the cycles from the first row transfer to the last fall below that rate. The scan misses the rate at ``H`` = 2,048 (0.656 rows per cycle), because a window there holds about nine terms of as many columns and costs three cycles to open and close and about one cycle per column, and meets it at ``H`` = 128.

On dense work units ``test_dense_rate`` runs the layer of ``test_window_rate`` with ready sinks and fails above ``terms / 4`` cycles plus 12 cycles per work unit between the first and the last marker, which is four terms per cycle with a fixed start per work unit. ``test_window_rate`` keeps its limit of 0.5 cycles per term.

Sizes
-----

The sizes of the unit are macros of the size section of ``rtl/bw_defs.vh``. A build that defines ``BW_SIZE_REDUCED`` takes them from ``syn/bw_size_reduced.vh`` instead, which the unit layout uses. Every stage, state machine and RAM wrapper is kept at the reduced sizes.

.. list-table::
   :header-rows: 1

   * - Macro
     - Sets
     - Full
     - Reduced
   * - ``BW_EDGE_SLOTS``, ``BW_EDGE_SLOT_W``
     - slots, their regions in the slot RAMs and the edge queue, and the slot fields inside the unit
     - 8, 3
     - 4, 2
   * - ``BW_EDGE_COLUMNS``
     - vertices of a work unit: head registers, column mask and column state RAM
     - 1,024
     - 128
   * - ``BW_EDGE_ROW_DEPTH``
     - rows per row queue lane
     - 512
     - 256
   * - ``BW_EDGE_COLPTR_BEATS``, ``BW_EDGE_ROWIDX_BEATS``, ``BW_EDGE_COEF_BEATS``, ``BW_EDGE_SELF_BEATS``
     - beats of the four slot regions: columns / 16 + 8, cap / 16 + 8, cap / 32 + 8 and columns / 32 + 8
     - 72, 264, 136, 40
     - 16, 40, 24, 12
   * - ``BW_WU_CAP_MAX`` (shared with ``bw_host``)
     - items of an edge queue region and rows of the sorted RAM
     - 4,096
     - 512
   * - ``BW_GATHER_SLOTS`` (shared with ``bw_gather``)
     - window height and deduplication bitmap
     - 4,096
     - 512

The read tag keeps three slot bits and the response queues keep 128 beats at every size. A work unit must not have more vertices than ``BW_EDGE_COLUMNS``, and the checker fails one that has. ``bw_cmd`` cuts its work units at ``BW_EDGE_COLUMNS`` vertices, a term of its cut condition that never fires at full size, where an interval holds at most 1,024 vertices.

``make bench-unit_edge_reduced`` runs the tests that fit a work-unit cap of 512 on the reduced build, with the cap, column count, slot count and buffer slots given as plusargs.

Tests
-----

``make bench-unit_edge`` runs the unit bench from a random initial state, with ``dv/checkers/bw_edge_checker.sv`` bound. Expected streams come from ``dv/units/edge/edgeorder.py``, an implementation of the window and ordering rules written from the interface specification. The bench splits every transfer into its edges or rows, checks that an edge transfer carries one to four edges (a marker carries none) and that a row transfer carries one to four ascending rows of one window, checks that the rows of every window are exactly the distinct source rows of its edges (for a row-pass unit, those that no earlier unit of its interval sent, and its first row), and compares the edges with the model edge by edge, flag by flag and window by window. An edge that ends a window inside a transfer shows up as a missing ``win_last``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_sliding_windows``
     - rows in three clusters, so windows slide over empty rows, at flen_in 128, 500 and 1,024 (``H`` of 2,048, 256 and 256)
   * - ``test_gcn_layer``
     - a SUM_COEF layer with self loops on 1,500 vertices at flen_in 128 and 500
   * - ``test_empty_and_dedup``
     - a work unit with no edges (marker only), rows shared by 40 columns, multi-edges, SUM and MEAN
   * - ``test_hub_pieces``
     - three hubs cut into pieces, one with five edges from its own row
   * - ``test_faults``
     - ``ROW_RANGE``, ``ROW_ORDER`` and both ``SLICE`` ends with their addresses, the kill that follows, then another context
   * - ``test_offsets_past_4g``
     - colptr from 0xFFFFFFC0 and colptr values from 2^30, so that colptr, rowidx, coef and the ``ROW_RANGE`` fault address lie past 4 GB
   * - ``test_window_rate``
     - four terms per cycle inside windows and the dense rate, with and without backpressure on both output streams
   * - ``test_throughput``, ``test_sparse_wide``
     - the figures above, with every edge and row checked
   * - ``test_sparse_rate``
     - the sparse stream rate, a known failure
   * - ``test_sparse_port_rate``
     - distinct rows per cycle on sparse work units at ``H`` = 2,048 and 128 against the port rate
   * - ``test_dense_rate``
     - four terms per cycle between markers on the dense layer of ``test_window_rate``
   * - ``test_rows_ahead``
     - the row stream of three work units runs ahead of their edges while ``m_edge_ready`` is held low, and every window's edges go out once its rows are taken
   * - ``test_wrap_slots``
     - flen_in 500 (``H`` = 256) with sources over rows 0 to 767 and a sink that takes a window's rows only after the edges of the window two back (the slot pins of ``bw_gather``), which deadlocks if edges wait for a whole work unit's rows
   * - ``test_kill_row_shown``
     - a killed unit's only row transfer (``win_last``) held shown across the kill while its freed slot is taken by another context's unit: the released pointer of the reused slot is not moved, the other context's streams check against the model, and the dropped marker counts the shown window
   * - ``test_kill_run_shown``
     - a killed unit's first edge transfer, four terms of a ten-term run, held shown across the kill while another context's units queue behind it: the cut run is taken, the dropped marker follows it and counts the cut window, and the other context's streams check against the model
   * - ``test_kill_rows_queued``
     - a context killed with 644 rows queued behind another context's 642 while ``m_row_ready`` is low: idle within 40 cycles, none of its rows sent, a dropped marker with no window
   * - ``test_kill_queued``
     - a context killed with three work units of edges queued behind another context's edges: its queued edges freed in one cycle, its slots free, one dropped marker per work unit with ``m_edge_windows`` equal to its windows taken on rows and not sent on edges, no row of the context after the kill but a transfer already shown, and the other context's streams unchanged
   * - ``test_reset_mid_traffic``
     - reset with reads and windows in flight, the memory reset with it, a work unit taken in the first cycle after reset
   * - ``test_kill_in_flight``
     - two contexts killed with reads outstanding, one of them after error responses, while a third runs on, then every context idle with all 128 read credits back and the killed context reopened
   * - ``test_kill_read_waiting``
     - a graph read held without ready for six cycles and then killed: the read is unchanged while it waits, withdrawn in the first cycle of the kill and never issued, another context's work unit matches the model, and every context is idle with all 128 read credits back
   * - ``test_sparse_windows``
     - 600 columns over 2^20 rows at flen_in 1,024 BF16 (``H`` = 128) with self loops, then at flen_in 500 without, two hubs cut into 10 pieces in all, one with two edges from its own row, and a work unit of 60 columns with no edges: 2,922 terms in 2,274 windows
   * - ``test_sampled``
     - sampled MEAN with self loops over 8 slots, a quarter of them empty and one vertex with none filled, then 64 slots over 40 rows so that rows repeat, then a filled slot at ``nv``
   * - ``test_row_pass_rate``
     - one interval of four units at ``H`` = 2,048 whose first unit sends every row, so that the row passes of the next units find every row claimed: one rowidx beat per cycle
   * - ``test_claims_clear_hub_first``
     - an interval of another context on the same half that opens with two hub pieces, taken by the scan, and goes on with row-pass units whose rows the first context sent: the claims are cleared at the first hub piece
   * - ``test_row_pass_geometry_change``
     - a row-pass unit at flen_in 500 (``H`` = 256, 3,840 terms) followed by one of another context at flen_in 16 (``H`` = 2,048) with sources over all 2,048 rows, and a sink that holds the second context's rows until the first marker is taken, as ``bw_gather`` does at a geometry change: both markers within 8,000 cycles

The checker fails a row sent twice in a window, an edge ahead of its window's rows or from a row sent neither in its window nor, for a row-pass unit, in an earlier window of its interval, a run that is out of row order or ends inside a window, a marker inside a run (except a dropped marker of the context whose transfer the kill cut, which also closes the run), a self edge away from its own row, a transfer of no edge or of more than four, a marker that carries edges, a row transfer of no row or of more than four, rows of a transfer that do not ascend, a transfer that changes while it waits, a graph read that changes or is withdrawn while it waits, unless its context's kill is high in that cycle, a marker without a work unit, a dropped marker whose window count differs from the windows taken on rows and not sent on edges, a write past the end of an edge queue region, a read across 128 bytes, a response queue overflow, a row pushed into a full row queue lane, a marker that is not dropped and has no ``m_rows_valid`` report of its work unit before it, and a colptr or selfcoef beat window of the single-window pass that moves before it holds two beats. It walks the lanes of a transfer in order.

Not done
--------

* The row pass (``bw_edge_rows``, the rowidx copy and the written bits) has not been synthesized, so its timing at 425 MHz is unmeasured. Its stage load goes from the RAM's read register through 16 bitmap lookups and 120 lane compares in one cycle.
* Only single-window units take the row pass. Windowed units keep the rows of the scan at four terms per cycle, and no unit's rows are checked before it is dispatched.
* The sparse target is missed (``test_sparse_rate``). Windows are still formed one at a time from the column heads, at three to five cycles each. Sorting each work unit's edges by source row as they load, forming the windows in one pass over the sorted rows and regrouping them by column would bring the cost down to about one cycle per window. It is not built. The limit of 1,126 cycles cannot be met even then, because the work unit has 2,758 windows and a transfer on either stream never holds two windows.
* The rows per cycle of sparse work units at ``H`` = 2,048 miss the port rate (``test_sparse_port_rate``, 0.656 against 1.0). Sending each window's first term from the column state took one cycle off every window with more than one column. The column pass overlap of `Dense work units`_ is not built, and `Target cases`_ shows that it and a one-cycle opening would still leave 0.90 rows per cycle, so the target needs the sort by source row.
* The synthesis estimate of the reduced unit still misses 425 MHz, although the layout meets it. A synthesis of the reduced ``bw_edge`` alone with the unit constraints of the layout, run by hand outside the make targets, gives 155,422 cells and a worst slack of -234.2 ps (total -97,451 ps), against 401,653 cells and -999.6 ps at the previous reduced size with the loop through the read address. Its worst path runs from the head of the colptr beat window through the column ends and the four steps to the held group. The next paths were the read request outputs from the fetch entry (-207.4 ps), which now leave from the registered beat range, and the windowed scan's run from the rowidx RAM to the window end (-171.3 ps) and to the coef read address, which now comes from the run's cursor. After these two changes ``make pnr UNIT=bw_edge`` meets setup and hold at both corners at the reduced size (worst setup +46.7 ps at WC, on the window end). The full size has not been laid out.
* The edge queue regions (``bw_edge_queue``) and the split of the scan have not been synthesized, so their timing at 425 MHz is unmeasured. The output stage reads the head region through a 16-item buffer of flops, and the region's released pointer is selected from eight by the head slot before the read address is formed.
* Rows of a killed context are dropped at the head of the row queue only, behind the rows of other contexts queued ahead of them. They no longer keep the context busy, but a killed context's transfer already shown on ``m_row_*`` does, until ``bw_gather`` takes it, and nothing bounds that wait in ``bw_edge``.
* The second and third steps of the smallest head take every pairwise compare of eight inputs (and then of four) at once. A synthesis of ``bw_edge_heads`` alone with the layout flow's unit constraints, run by hand outside the make targets, no longer shows a failing path between registers among its 3,000 worst endpoints (which reach -17.3 ps), against -133.7 ps for the second step and -132.1 ps for the third before. The area of the unit grew from 29,200 to 31,565 square microns. The first step still fails: the window end reaches all 1,024 head compares, and with no input delay on ``window_end`` its worst path misses by 242.7 ps (by 346.5 ps with the unit's 40% input budget). Copies of the window end register per group of heads would cut that fanout, but the synthesis merges equal registers, and registering the compares costs a cycle per window.
* A window whose rows were only partly taken when its context was killed is left open on the row stream, and ``bw_gather`` counts its rows with the next window. The top-level checks of ``bw_gather`` on a design without its side of the dropped marker report this as a row transfer of another work unit inside a window.
* A run whose last group fills all four lanes cannot see its end, so it costs one more cycle, which carries only the first term of the next column.
* A hub piece of a sampled layer (possible only when ``WU_CAP`` is below ``samples + 1``) is sorted within the piece alone, so terms are not in row order across pieces. ``bw_cmd`` raises the cap of a sampled layer to ``samples + 1``.
* The choice of the four lanes goes from the rowidx RAM output through four comparisons and the self-edge placement to the next read address in one cycle. A synthesis of ``bw_edge`` alone at 425 MHz, which is not a make target, failed on the rank write address of ``bw_edge_sort``, which is now pipelined, and on paths from ``ctx_kill`` and ``cfg_win_base`` timed with the input delays of the top level. The lane choice did not fail there. The row grouping of ``bw_edge_dedup`` and the row transfers of ``bw_edge_out`` were synthesized alone in the same way, and their worst paths between registers have +22.6 ps (the bitmap lookup and the packing of new rows into a group) and +345 ps. A synthesis of the whole ``bw_edge`` alone in the same way gives a worst slack of -412.5 ps (the lane choice from the rowidx RAM to the window end), against -410.1 ps before the row grouping and the pipelined rank (the second step of the smallest head), and the synthesis tool's estimate of the miss after layout went from 436 to 273 ps. ``make synth`` has not been run on these changes.
* The next marked column goes from ``active_reg`` of ``bw_edge_heads`` through the two-level priority encoder to the read address of the column state RAM in one cycle. A synthesis of ``bw_edge_heads`` alone misses by 297.5 ps on that path with the layout flow's port budget at its output, and the path inside ``bw_edge`` has not been timed.
* The fetch of a slot starts only when the previous slot has issued all its reads, and at most 128 beats are outstanding, which covers about 0.75 beats per cycle at a 170-cycle round trip. The response queues are 128 beats deep to match.
* The slot RAMs have depths that are not powers of two. Synthesis lint warns that a read could pass their end, which the addressing never does.
