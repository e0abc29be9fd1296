bw_gather
=========

The gather unit keeps source feature rows in the 512 KB input buffer and sends every edge from ``bw_edge`` on to ``bw_agg`` together with its row, up to four rows in one beat of ``BW_BEAT_BYTES`` (512 bytes). Rows that the current interval already fetched are reused. Other rows are read from the feat_in window through lane ``BW_RD_GATHER``. The unit is built from ``bw_gather`` (geometry, slot state, transfer registers, fills, reads and response path), one ``bw_gather_bank`` per tag bank (the row lookup of one slot bank: its tag RAM, decision, fill entries and fetch jobs), ``bw_gather_read`` (edge entries, row places and the choice of each beat), ``bw_gather_stage`` (the read stage, buffer banks, rows read ahead and their staging words), ``bw_gather_pick`` (the choice of the edges of a beat and of the rows read ahead) and ``bw_gather_beat`` (byte rotators and the output stages).

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``BW_GATHER_SLOTS``, ``BW_GATHER_FILLS`` and ``BW_GATHER_BANKS`` are powers of two, ``BW_GATHER_TAG_BANKS`` is a power of two no larger than ``BW_GATHER_FILLS``, ``BW_FEAT_BYTES`` is a power of two of at least 64, ``BW_BEAT_BYTES`` is a multiple of 4, and ``BW_EDGE_LANES`` and ``BW_BEAT_TERMS`` are both 4. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

Buffer geometry
---------------

The buffer holds ``2 * BW_GATHER_SLOTS`` beats of 64 bytes, 8,192 at full size. A row is ``L = flen_in * esize`` bytes and ``R = ceil(L / 64)`` beats. The buffer is divided into ``N`` slots of ``S`` beats. ``S`` is ``R`` when ``L`` is a multiple of 64, because ``x_in`` is 128-byte aligned and such a row starts on a beat, and ``R + 1`` otherwise, because the row can start inside a beat. ``N`` is the largest power of two with ``N * S <= 2 * BW_GATHER_SLOTS``, at most ``BW_GATHER_SLOTS``. Row ``r`` of an interval in half ``h`` (the work unit's ``HALF``) is kept in slot ``(r + h * N / 2) mod N``, starting at beat ``slot * S``, exactly as it lies in memory. ``bw_edge`` uses windows of ``H = N / 2`` rows, so the rows of one window never share a slot.

.. list-table::
   :header-rows: 1

   * - ``S``
     - 1 or 2
     - 3 to 4
     - 5 to 8
     - 9 to 16
     - 17 to 32
     - 33
   * - ``N``
     - 4,096
     - 2,048
     - 1,024
     - 512
     - 256
     - 128
   * - ``H``
     - 2,048
     - 1,024
     - 512
     - 256
     - 128
     - 64

The table gives the full size. For example, rows of 128 INT8 elements take 4,096 slots of 2 beats, and rows of 100 take 2,048 slots of 3 beats. At the reduced size of 512 slots every ``N`` and ``H`` is an eighth of the table's.

The offset of half 1 lets the next interval fetch its rows while the current one aggregates. Work units usually start their windows at low rows, so without it the first window of the next interval would find every slot pinned by the last window of the current one, and its reads would wait until that window retires.

The geometry is the same for the whole buffer. A row whose layer has another stride ``S`` waits at the head of the row stage until every window in flight has retired and no fill is outstanding. Then the geometry changes and every valid bit clears in the same cycle.

Slot state
----------

.. list-table::
   :header-rows: 1

   * - State
     - Where
     - Meaning
   * - valid
     - flops, one per slot
     - the slot holds a row of the interval in its half bit
   * - half
     - flops, one per slot
     - interval id: the ``HALF`` of the work unit that fetched the row
   * - filling
     - flops, one per slot
     - a fetch of the row is outstanding
   * - row, context, last window
     - tag RAM, ``BW_GATHER_TAG_BANKS`` banks of 43 bits, eight of 512 words at full size
     - the row and context held, and the sequence number of the last window that used it
   * - owner
     - flops, one per half
     - context of the interval that holds the half

A row hits when its slot is valid, its half bit equals the work unit's ``HALF``, and the tag holds the same row and context. A hit reads nothing. A miss takes the slot unless the slot is pinned, that is, valid and last used by a window that has not retired. A pinned miss waits, and because windows retire in order this cannot deadlock.

Valid bits clear in one cycle in these cases:

.. list-table::
   :header-rows: 1

   * - Event
     - Slots cleared
   * - the marker of a work unit with ``IV_CLOSE`` leaves the edge stage
     - every slot of that half
   * - ``ctx_kill`` of the owner of a half
     - every slot of that half
   * - geometry change
     - every slot
   * - reset
     - every slot

A context therefore only hits on rows it fetched itself within its current interval. Tags in RAM are never trusted without their valid bit, and no counter has to survive a reset.

Rows of a work unit on half ``h`` must not reach the unit before the ``IV_CLOSE`` marker of the previous interval on half ``h`` has left the edge stage, because that marker clears every valid bit of the half. ``bw_cmd`` guarantees this: it dispatches the first work unit of an interval only when ``bw_pipe`` reports the half free, which is long after that marker. A half freed by a kill is the exception, and there the kill itself clears the half, and the killed context's marker clears nothing (see Kill). The row stream of ``bw_edge`` runs ahead of its edge stream only over work units already dispatched, so the rule holds with rows far ahead of edges.

Row stage
---------

A transfer on ``m_row_*`` carries one to four rows. The row stage looks up several rows per cycle by splitting the slots into ``BW_GATHER_TAG_BANKS`` banks (bank = slot modulo the bank count, eight at full size). Each bank has its own tag RAM bank, its own share of the ``BW_GATHER_FILLS`` fill entries (64 of 512 at full size) and its own queue of eight fetch jobs. The half offset is a multiple of ``BW_GATHER_SLOTS / 64`` slots, at least eight, so the bank of a row is the low bits of the row.

Two transfer registers hold the head transfer and the next one. Each cycle, the first pending row of every bank moves on, taken from the head transfer first and then from the next one. Rows of the next transfer join only while the head transfer does not end its window and both transfers have the same context and half, so the rows that move together belong to one window and one work unit and never share a slot. The check on context and half matters after a kill, because a killed work unit can stop in the middle of a window without its last row, and the next work unit's rows then follow without a window end. A transfer is accepted when the next register is free or is emptied in the same cycle.

The slot and the number of beats the row spans are formed for every row held in the two transfer registers, beside the choice of rows. The beat count needs only the low six bits of the byte offset.

The rows that move together then pass a selection queue and a decision register, one lane per bank. The selection queue holds up to two groups of rows, each with its slots and beat counts, and takes a group whenever it has room, so the transfer registers and ``s_row_ready`` never wait on a decision. From the head of the queue, the bank's tag RAM and the slot's valid and half bits are read as the rows move into the decision register, and the product ``row * flen_in * esize`` is formed as four partial products of the upper and lower 12 bits of ``row`` and the upper and lower 6 bits of the row length in bytes. The valid bit is stored as it will be after the cycle, that is, cleared by a retire, kill or geometry change of the same cycle and set by an allocation of the same slot in the decision register. A tag written by the decision register in the cycle that the same bank reads the same slot is forwarded. The decision register adds ``x_in`` and the partial products, which gives the byte offset of the row, and decides hit, pinned miss or miss in every bank at once. While a pinned miss waits there, its valid bit follows later clears. The next rows enter the decision register when every lane in it has decided. A row reaches the decision register at the earliest one cycle after it was chosen and two cycles after its transfer was taken.

A miss writes the tag, marks the slot valid and filling, takes the free fill entry that its bank picked a cycle earlier, and puts a fetch job in its bank's queue. A miss waits while its bank has no free fill entry or a full job queue. The row count of windows advances when the rows of the transfer with ``m_row_win_last`` have all decided.

A miss also waits on a slot that holds a valid row of the other half while that half is kept. A half is kept while its interval belongs to a layer with ``nv`` at most ``H``, set when the first row of such an interval is decided and cleared with the half's valid bits. ``bw_edge`` does not send a row again to a later work unit of such an interval once an earlier unit has sent it (the row pass of ``bw_edge``), so no window pins that slot for the later unit, and the keep rule stands in for the pin. The rows of a kept interval lie below ``H`` and map to slots of their own half, so only a layer of the other half with ``nv`` above ``H`` can meet them. The waiting miss always belongs to the younger interval, because every row of the older interval comes earlier on the row stream, and the older interval retires without it, so the wait cannot close a loop. The rule costs time where the other half holds a layer with ``nv`` above ``H``. Such a miss used to wait only for the pin of the last window that used the slot, and now waits until the kept interval retires, and every row behind it on the row stream waits too (up to about 1,700 engine cycles for the second and third units of the target layer's first interval). No test measures that cost. ``top_rowahead.test_keep_other_half`` checks the rule for exact results, and fails without it.

A pinned miss is the only thing that holds the row stream for slots. When ``bw_edge`` sends rows of later windows ahead of their edges, rows that hit or find a free slot go on, and the first row whose slot is still pinned by an earlier window stops the row stage until that window retires. ``s_row_ready`` then falls once both transfer registers are full, which bounds the row stream by free slots and pins.

Reads in flight
---------------

The fetch job reads the row's beats in reads of one or two beats, two only from an even beat, so no read crosses a 128-byte boundary. Jobs are taken from the bank queues in turn, one read request per cycle, and a new job is loaded in the cycle that the last read of the previous one is taken. The tag holds the fill entry (bits 14..6) and the beat within the row (bits 5..0). Beats go into one response queue per port, and the queue heads are written into the buffer, both in one cycle unless they fall in the same bank. A fill entry counts its beats, and the last beat clears the slot's filling bit.

A read is issued only while the unit holds credits for its beats. There are 384 credits. A credit is taken when the read is issued and returned when its beat is written into the buffer, or at once for the beats of a killed context. At most 384 feature beats are therefore requested and not yet written, and each response queue holds 384 beats, so a queue cannot overflow even when every outstanding beat returns on one port. On the target case the 384 beats are 192 two-beat reads spread over both ports, which leaves 64 of the 256 entries of the two ``bw_rob`` trackers to the other readers. The credits count beats, not reads, and each tracker holds 128 reads of its own port, so feature reads can take every entry of one port when the port mask sends them all there or when reads average fewer than two beats (rows of 500 bytes, about 213 reads). That only slows the other readers of that port.

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
     - Bound it must cover
   * - read credits (beats requested and not yet written)
     - 384
     - 350 beats: two beats per cycle over a round trip of about 175 cycles
   * - fill entries
     - 512, 64 per bank
     - rows requested and not complete (175 at one row per cycle) plus queued jobs (64), about 30 per bank
   * - fetch jobs
     - 8 per bank, 64 in all
     - misses decided ahead of the read requests
   * - response queues
     - 384 beats each
     - every outstanding beat on one port
   * - tag
     - fill entry 9 bits, beat 6 bits
     - 512 entries and rows of up to 33 beats

The figures for the requirements' target case follow. The layer has 2,048 rows of 128 INT8 bytes, so ``S`` is 2, ``N`` is 4,096 and ``H`` is 2,048, and every source of an interval falls in one window. An interval holds 1,024 destinations (``V_MAX``), so the layer is two intervals of about 8,200 edges each. An interval's edges touch about 2,048 x (1 - e^-4) = 2,010 distinct rows, so each interval misses on about 2,010 rows, and the layer reads about 8,040 feature beats and about 1,500 beats of edge arrays, about 9,500 beats in all. Every miss is one two-beat read, because the rows are 128-byte aligned. At one read per cycle the two ports carry two beats per cycle, and the misses of an interval are requested in about 2,010 cycles. A 170-cycle memory and about five cycles of request path, read tracker and response queue give a round trip of about 175 cycles, so 350 beats must be in flight. 384 credits carry 384 / 175 = 2.19 beats per cycle. Rows in flight are then about 175, and the rows of one interval spread evenly over the eight banks, about 22 per bank, well inside the 64 fill entries of a bank.

Rows of 64 bytes or less are one-beat reads, so one read per cycle carries one beat per cycle, half of both ports. That is a stated limit of the architecture. Rows of 500 bytes are four or five reads each and still reach one read of two beats per cycle.

Edge stage
----------

The edge stage takes four-lane transfers from ``m_edge_*`` into an input register and moves them on into three edge entries. The oldest entry is the head. A transfer is accepted while the input register is free or an entry is free. An entry keeps its transfer until every edge of it has left in a beat, so the stage looks at the next eight to twelve edges of the stream. Edges of an entry may be used only once its window's rows have all decided in the row stage, that is while the row count of windows is more than the number of windows that come before the entry's window in the edge stage. Otherwise a slot could still hold the row of an earlier window.

Every entry lane keeps its row's slot, first buffer beat, byte offset and banks in registers. They are formed from the input register as a transfer moves into an entry, and again from the entry in every cycle after, so that a geometry change reaches them before any window of the new geometry opens. The valid and filling bits of every lane's slot are also read into a register in every cycle. Because that register is a cycle old, the edge stage compares with the row count of the previous cycle, so an entry never opens before the slot state it reads shows the fills that its window started. Both registers keep the slot lookup and the row arithmetic out of the choice of the beat.

The rows of a layer decide the beat form, as the feature stream requires:

* INT8 rows of up to a quarter beat (128 bytes at full size, 32 at reduced size) go up to four to a beat, and rows of up to a chunk of ``BW_FEAT_BYTES`` (256 bytes, or 64) up to two.
* Longer INT8 rows and every BF16 row go out as ``ceil(L / BW_FEAT_BYTES)`` chunks, one beat each. The chunk index ``m_feat_chunk`` has ``BW_AGG_CHUNK_W`` bits.

The buffer has ``BW_GATHER_BANKS`` banks (bank = buffer beat modulo the bank count), sixteen of 512 beats at full size. A row of ``L`` bytes at offset ``o`` in its first beat spans ``ceil((o + L) / 64)`` consecutive beats, which are always in different banks. A bank is read once per cycle, so rows that share a bank cannot be read in one cycle. A row of 128 bytes takes an aligned pair of banks, one of eight pairs, and four random rows find four free pairs with a probability of only 0.41.

For rows of up to a quarter beat, rows are therefore read ahead of their beats. Each entry lane has a staging word of a quarter beat. In every cycle that the read stage can take a choice, the unit chooses the beat and up to four rows to read ahead, on banks that the beat does not use:

1. The beat starts at the oldest edge not yet sent, once its row is staged or its slot is valid, no longer filling and on free banks. Each following edge joins while the beat holds fewer than four terms, the edge before it did not end its destination run, and the edge's row is staged or ready on banks that no earlier edge of the beat reads. The beat may run on from the head entry into the next entry, because both then belong to one window and one run. The first edge that fails ends the beat, so edges stay in order.
2. The rows read ahead are the first four edges after the beat, among the twelve, whose row is not staged, whose window's rows have decided, whose slot is ready, whose banks the beat does not use, and whose banks no earlier such edge uses, whether or not that edge is read ahead itself. Edges of an entry behind a marker, of a killed context or of a layer with rows over a quarter beat are not read ahead.

Both rules are formed in parallel from the bank clashes of every pair of the twelve positions and from counts of the positions below each one, so no part of the choice walks the positions in turn. The choice ignores ``m_feat_ready`` and ``ctx_kill``, which only gate what it chose: a beat of a killed context is not sent, and a row of a killed context is not read ahead.

The choice is registered in a read stage, which holds the beat's fields, the rows to read with their banks and first beats, and the windows that the choice retires. The read stage reads the buffer banks as it moves into the beat stage, so the choice, whose positions come from entries kept in a ring, and the bank addresses are timed in separate cycles. The read stage takes a new choice when it is empty or moves on in the same cycle, and the choice then updates the entries at once, so the next choice sees the edges and staged rows of this one. A row read ahead is rotated in the cycle after its read and written into the staging word of its entry lane, which is exactly when the beat that may take it has its rows rotated, so a beat can use a row read ahead by the choice before it. The buffer banks are read only in a cycle in which the beat stage has room, so their read data never changes under a beat that waits for ``m_feat_ready``. A context killed while its choice waits in the read stage reads nothing more, and its beat is dropped there, as a beat of a killed head is. A staging word is written once per transfer held in its entry, and a slot stays pinned until its window retires, so a staged row is the row its edge names.

When a beat ends at the end of a run after one or two edges, the next run joins it as a second destination in terms 2 and 3 (a pair beat) with its first one or two edges. Their rows must be staged or ready on free banks, and the destination must differ from the first in the lowest bit. If the second run does not end in the beat (``m_feat_pair_run_last`` low), the next beat starts with its next edge, as every beat starts at the oldest edge not yet sent. Its edges must belong to the window of the first run. The row must be INT8 with ``pad16(flen_in)`` of 16, 32, 64 or 128 elements, and the work unit must not be a hub piece. A beat therefore never holds edges of two windows, and two runs of one destination never share a beat.

Rows longer than a quarter beat are not read ahead. Their beats take edges of the head entry only, read in the beat's own cycle, as many as the beat form allows, up to the first bank conflict. A chunk reads the ``BW_FEAT_BYTES / 64 + 1`` beats (five at full size) from beat ``chunk * BW_FEAT_BYTES / 64`` of its slot, one chunk per cycle.

Each term's beats are rotated by the row's offset, bytes past the end of the row are zeroed, and the term is placed at its quarter-beat or half-beat stride. A term read ahead comes from its staging word. The result is registered before ``m_feat_*``.

The window's rows count as retired for the edge stage when the last beat of its ``win_last`` transfer is chosen, but its slots are released to the row stage only when that beat leaves the read stage, after its last read. A choice that only retires windows (a dropped marker or a dropped edge entry) passes the read stage in one cycle, and such drops wait while the read stage holds a choice that cannot move, so windows are released in order. Otherwise a stalled output could hold the last read of a window while the row stage filled its slots with the rows of the next one. A marker goes out with zero data and no terms. A marker with ``IV_CLOSE`` retires its interval as it leaves the edge stage.

Kill
----

Items of a killed context are dropped instead of sent, its fill entries are freed, its queued fetch jobs are dropped and the credits of beats that will not arrive are returned. A read already offered on ``m_rd_*`` stays offered, unchanged, until it is taken, as the handshake requires. It is then issued without taking credits, and its beats are dropped like every other beat of the killed context. An edge entry of a killed context is dropped at the head. A dropped ``win_last`` transfer retires its window once the row count is past it.

``bw_edge`` does not send the edges of a killed work unit that it still holds. It sends one dropped marker per killed work unit instead (``s_edge_drop`` high), with ``s_edge_windows`` set to the number of that work unit's windows whose ``win_last`` row transfer has been shown on ``m_row_*`` and whose ``win_last`` edge transfer will not come. A row transfer that is shown is always taken, because killed rows decide without a lookup, but it may be taken after the marker arrives. At the head of the edge stage a marker therefore waits until the row count is at least ``s_edge_windows`` ahead of the retire count, and then retires that many windows in one cycle. A dropped marker then leaves without a beat, whatever ``ctx_kill`` shows, because its context may already have been reopened, and only the context field of its info is read. A dropped marker, and any marker of a killed context, retires its windows but never its interval. The kill has already cleared the valid bits of the killed owner's half, and by the time the marker arrives that half may hold the rows of another context's new interval. ``s_edge_windows`` is zero on every other marker. A kill with thousands of edges queued therefore costs the edge stage one cycle per killed work unit. A window whose rows were only partly taken at the kill has no ``win_last`` row transfer, so neither unit counts it.

A row transfer of a killed context that is shown on ``s_row_*`` is taken in the cycle it is shown and dropped, whatever the row stage holds, and so is a killed context's transfer in the next-transfer register that does not join the head. Their rows need no decision, but a ``win_last`` among them ends a window that ``bw_edge`` counts as owed, so the unit counts that window once every row ahead of it has decided (the transfer registers, the selection queue and the decision register are empty), and takes no live transfer until then, to keep the windows in stream order. An edge transfer or a plain marker of a killed context that is shown on ``s_edge_*`` is also taken at once and dropped. A dropped ``win_last`` edge transfer adds its window to the next marker that enters the edge stage, which is the dropped marker of the same work unit, so the window is retired in stream order and only once the row count is past it. A shown transfer of a killed context therefore waits for no slot, credit or entry of another context. A killed context's transfer already in the head register, a group in the selection queue or the decision register, and an edge entry already in the edge stage still move with their stage and are dropped in order, but they no longer keep the context busy: each carries a dead bit that is set once its context is seen killed and stays set after a reopen, so the item is still dropped, and rows of a dead transfer never join a live one of the same context.

``idle[c]`` is low while context ``c`` has a live row transfer in the row stage, a live edge entry other than a dropped marker or a beat in the edge stage, a fetch job or fill entry, or a half, and while a response queue holds a beat of the context. The response queues keep a count of beats per context for this, so the traffic of other contexts never keeps a killed context from showing idle. A transfer that is shown on ``s_row_*`` or ``s_edge_*`` and not yet taken is counted by ``bw_edge``, not here. A dropped marker holds no data and can arrive after its context has been quiesced, so it never makes the context busy again.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``s_edge_drop``
     - 1 bit
     - the marker stands for a work unit dropped by a kill
   * - ``s_edge_windows``
     - 13 bits
     - on a marker, the windows of its work unit to retire without their edges, 0 to 4,096

Throughput
----------

The edge stage sends one beat per cycle while rows hit or have arrived. On the target case the layer has 18,432 terms (16,384 edges and 2,048 self edges) in runs of about nine terms, and it must be aggregated in the 5,600 cycles of the port target, about 3.3 terms per cycle. Because a run may start in the upper half of a pair beat and go on, a run of nine terms takes five halves of beats, which is 3.6 terms per cycle without bank conflicts (the bw_agg page works the spread of run lengths). Beats that stop at the first bank conflict and at the end of a transfer reached 2.04 terms per cycle on the dense case before rows were read ahead.

The row stage takes up to four rows per cycle on rows that hit. Rows that miss are bound by the read requests, one per cycle, which is also the bandwidth of both ports for rows of 128 bytes. A transfer of rows in distinct banks takes one cycle. A window's edges wait for its rows, and the rows of the next window pass while the current one's edges go out.

The figures below come from ``make bench-unit_gather`` (test ``test_row_rate``). Each case is one work unit of 256 distinct rows of 128 INT8 bytes in one window, sent as transfers of four ascending rows, followed by three work units of the same interval on the same rows. The first work unit misses on every row and the three after it hit. The rate is the number of rows over the cycles from the first to the last transfer taken. The test fails below the stated rate.

.. list-table::
   :header-rows: 1

   * - Case
     - Stated rate (rows per cycle)
     - Measured
   * - consecutive rows 0 to 255, hits
     - 3.5
     - 4.00
   * - 256 rows scattered over 2,048, hits
     - 3.5
     - 3.84
   * - consecutive rows, misses
     - 0.9, set by the read requests
     - 1.38
   * - scattered rows, misses
     - 0.9, set by the read requests
     - 1.01

The figures below come from ``make bench-unit_gather`` (test ``test_read_rate``). Each case is one interval of four work units of 64 destinations on the same rows of 128 INT8 bytes, sent as four-edge transfers. The first work unit fetches the rows, and the three after it hit and are measured. Both cases run with the output ready in 90% of cycles. The test prints each figure and fails below the stated rate.

.. list-table::
   :header-rows: 1

   * - Case
     - Terms per run
     - Stated rate (terms per cycle)
     - Measured
   * - dense: in-degree 0 to 18 over 128 rows
     - about 9
     - 3.0
     - 3.13
   * - sparse: in-degree 0 to 16 over 2,048 rows
     - about 8, rows rarely shared
     - 1.0
     - 3.05

The figures below come from ``make bench-unit_gather`` (test ``test_reads_in_flight``). Two work units, one on each half, each take 1,536 distinct rows of 128 INT8 bytes scattered over the 2,048 rows of one window, so every row misses. The memory answers each read after exactly 170 cycles, takes the reads on the two ports in turn and returns one beat per port per cycle. The request rate counts reads over the cycles from the first read to the last. The beats in flight are the credits in use, averaged over the cycles from the 400th read to the 400th before the last. A second run with a 300-cycle memory shows that the credits, not the memory, then bound the beats in flight. The test fails below the stated figures, and the bound checker fails any cycle with more than 384 beats in flight.

.. list-table::
   :header-rows: 1

   * - Case
     - Stated figure
     - Measured
   * - 170-cycle memory: read requests per cycle
     - 0.95
     - 1.000
   * - 170-cycle memory: beats in flight, average
     - 330
     - 343
   * - 300-cycle memory: beats in flight, largest
     - 384
     - 384

The requirements' port-utilization target is measured at the top level by ``make bench-top_targets`` (test ``test_port_utilization``), and its figure is given on the edge unit page.

Sizes
-----

The sizes of the unit are macros of the size section of ``rtl/bw_defs.vh``. A build with ``BW_SIZE_REDUCED`` takes the values of ``syn/bw_size_reduced.vh``, at which the unit is laid out. Every stage, bank and queue is kept, with fewer slots, banks and entries.

.. list-table::
   :header-rows: 1

   * - Macro
     - Full size
     - Reduced size
     - Sets
   * - ``BW_GATHER_SLOTS``
     - 4,096
     - 512
     - the slots, a buffer of twice as many beats (512 KB or 64 KB) and the window height of ``bw_edge``
   * - ``BW_GATHER_BANKS``
     - 16
     - 8
     - the buffer banks, of 512 or 128 beats
   * - ``BW_GATHER_TAG_BANKS``
     - 8
     - 4
     - the banks of the row stage, with tag RAMs of 512 or 128 words
   * - ``BW_GATHER_FILLS``
     - 512
     - 64
     - the fill entries
   * - ``BW_GATHER_CREDITS``
     - 384
     - 64
     - the read credits and the depth of each response queue
   * - ``BW_BEAT_BYTES``, ``BW_FEAT_BYTES``
     - 512, 256
     - 128, 64
     - the output beat, its quarter-beat staging words and its chunk

The reduced tag RAMs are 128 words deep, so they map to macros rather than flip-flops. At the reduced sizes ``make pnr UNIT=bw_gather PNR_LAYOUT=0`` gives 167,969 cells, 22,218 of them registers, and 86 register-file macros, and the synthesis estimate meets the clock. The rate figures above hold at full size only.

Tests
-----

``make bench-unit_gather`` runs the unit bench with ``dv/checkers/bw_gather_checker.sv`` bound. The checker keeps its own record of which fill wrote each buffer beat, and fails any read of a slot, in a beat's own cycle or ahead, that its context did not fetch in its current interval, or of a beat that another fill wrote. It also checks that every edge leaves as its chunks or as one term of a beat, a pair beat's second run included, in arrival order, and that no more than 384 beats are in flight.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_hits_within_interval``
     - three work units of one interval on the same rows: every row fetched once
   * - ``test_rows_past_4g``
     - INT8 rows of 500 bytes from ``x_in`` 0xFFFFFC00 across 4 GB, and BF16 rows of 2,048 bytes of a layer of 16,777,215 vertices, read up to 36 GB
   * - ``test_pins_and_lengths``
     - flen_in 500, 602, 1,000, 64, 1 and 1,024, output ready 30%, rows that share slots across windows
   * - ``test_geometry_and_isolation``
     - three contexts with the same rows and different data, two geometries, interleaved by interval
   * - ``test_interval_retire``
     - the third interval on a half fetches its rows again
   * - ``test_kill``
     - one context killed in mid-interval while another runs on, all credits and every fill entry back, then the context reopened
   * - ``test_kill_windows``
     - rows of three work units run ahead of their held edges until a slot is pinned, then the context is killed and each work unit sends one dropped marker with its window count instead of its edges, with another context's work behind it: window counts equal, credits and fill entries back, the context idle within 300 cycles
   * - ``test_kill_marker_waits``
     - a dropped marker that counts two windows arrives while the second window's rows are still held back: it waits at the head of the edge stage, then retires both windows once the killed rows are taken, and another context's work behind it is correct
   * - ``test_kill_half_reuse``
     - a killed context's edges and interval-closing marker reach the edge stage after another context's new interval has taken the half that the kill freed: the marker clears nothing and the new interval's beats are correct
   * - ``test_kill_shown_behind_pinned``
     - another context's last rows wait at the decision register for slots its own first window pins while its edges are held, and a context killed with transfers in the row stage and one shown behind them is idle within 200 cycles (2 cycles in the run) while the other context is still held; the other context then finishes against the model with equal window counts and every credit back
   * - ``test_kill_offered_read``
     - a context is killed while its read waits on a stalled ``m_rd_ready``: the read stays offered and unchanged for 30 cycles, is the next read taken, and every credit and fill entry comes back while another context runs on
   * - ``test_reset_mid_traffic``
     - reset with fills and edges in flight, the memory reset with it, a row taken in the first cycle after reset
   * - ``test_throughput``
     - rows of 128 and 500 bytes that mostly miss, with a fixed 170-cycle memory, rate reported
   * - ``test_read_rate``
     - the stated terms per cycle above, every beat checked
   * - ``test_row_rate``
     - the stated rows per cycle above, every beat checked and every fetch counted
   * - ``test_reads_in_flight``
     - the stated read rate and beats in flight above, every beat checked
   * - ``test_pair_beats``
     - runs of one and two edges: pair beats are formed at flen_in 128 and 64 and never at 100, every beat checked
   * - ``test_release_under_stall``
     - rows that share slots across windows at flen_in 1,000 and 500, the output ready in 5% of cycles and a memory of 2 to 6 cycles, so the next window's fills wait on the last read of the window before it; every beat and every slot read checked

``make bench-unit_gather_reduced`` runs nine of the tests on the reduced sizes. It leaves out ``test_read_rate``, ``test_row_rate``, ``test_reads_in_flight`` and ``test_pair_beats``, whose figures and row lengths are those of the full size, and ``test_pins_and_lengths`` and ``test_throughput``, which pass there but take about ten minutes at the 64-byte chunk. The bench reads the slot count, beat and chunk from the widths of the unit and the credits from their reset value.

The bench sends rows as transfers of one to four ascending rows and edges as transfers of one to four edges, never across a window, and checks the data of every term of every beat. The first four also compare the number of row fetches with a model of the hit rules written from this page.

Not done
--------

* No read error response is applied on the gather unit bench (the edge bench applies one).
* The fill table (512 entries) is kept in flops, not in RAM.
* The response queues hold ``BW_GATHER_CREDITS`` beats each, because a bound on bank conflicts between the two ports is not proven, so each queue must take every outstanding beat.
* Fetch jobs leave the bank queues in turn, not in the order of their rows.
* The twelve staging words are 12,288 flip-flops beside the buffer banks.
* In ``make synth`` the unit misses 425 MHz by 207.7 ps on 317 endpoints. The pick, from the head of the entry ring through the twelve positions, still takes more than a cycle into the staged marks and the read stage; the known issues list the paths.
* A row read ahead is held back by an earlier edge on the same banks even when that edge is not read ahead itself, which a walk through the positions would avoid.
* ``rtl/bw_gather.v`` holds about 870 lines, above the split guideline of about 600 lines of logic.
