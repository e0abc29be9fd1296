bw_gather
=========

The gather unit keeps source feature rows in the 512 KB input buffer and sends every edge from ``bw_edge`` on to ``bw_agg`` together with its row, up to four rows in one 512-byte beat. Rows that the current interval already fetched are reused. Other rows are read from the feat_in window through lane ``BW_RD_GATHER``. The unit is built from ``bw_gather`` (geometry, slot state, transfer registers, fills, reads and response path), eight ``bw_gather_bank`` (the row lookup of one slot bank: its tag RAM, decision, fill entries and fetch jobs) and ``bw_gather_read`` (buffer banks, edge stage and byte rotators).

Buffer geometry
---------------

The buffer holds 8,192 beats of 64 bytes. A row is ``L = flen_in * esize`` bytes and ``R = ceil(L / 64)`` beats. The buffer is divided into ``N`` slots of ``S`` beats. ``S`` is ``R`` when ``L`` is a multiple of 64, because ``x_in`` is 128-byte aligned and such a row starts on a beat, and ``R + 1`` otherwise, because the row can start inside a beat. ``N`` is the largest power of two with ``N * S <= 8192``, at most 4,096. Row ``r`` of an interval in half ``h`` (the work unit's ``HALF``) is kept in slot ``(r + h * N / 2) mod N``, starting at beat ``slot * S``, exactly as it lies in memory. ``bw_edge`` uses windows of ``H = N / 2`` rows, so the rows of one window never share a slot.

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

For example, rows of 128 INT8 elements take 4,096 slots of 2 beats, and rows of 100 take 2,048 slots of 3 beats.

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
     - tag RAM, eight banks of 512 x 43 bits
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

Row stage
---------

A transfer on ``m_row_*`` carries one to four rows. The row stage looks up several rows per cycle by splitting the slots into eight banks (bank = slot modulo 8). Each bank has its own tag RAM bank, its own 32 of the 256 fill entries and its own queue of four fetch jobs. The half offset is a multiple of 64 slots, so the bank of a row is the low three bits of the row.

Two transfer registers hold the head transfer and the next one. Each cycle, the first pending row of every bank moves on, taken from the head transfer first and then from the next one. Rows of the next transfer join only while the head transfer does not end its window, so the rows that move together belong to one window and one work unit and never share a slot. A transfer is accepted when the next register is free or is emptied in the same cycle.

The slot and the number of beats the row spans are formed for every row held in the two transfer registers, beside the choice of rows. The beat count needs only the low six bits of the byte offset.

The rows that move together then pass a selection queue and a decision register, one lane per bank. The selection queue holds up to two groups of rows, each with its slots and beat counts, and takes a group whenever it has room, so the transfer registers and ``s_row_ready`` never wait on a decision. From the head of the queue, the bank's tag RAM and the slot's valid and half bits are read as the rows move into the decision register, and the product ``row * flen_in * esize`` is formed as four partial products of the upper and lower 12 bits of ``row`` and the upper and lower 6 bits of the row length in bytes. The valid bit is stored as it will be after the cycle, that is, cleared by a retire, kill or geometry change of the same cycle and set by an allocation of the same slot in the decision register. A tag written by the decision register in the cycle that the same bank reads the same slot is forwarded. The decision register adds ``x_in`` and the partial products, which gives the byte offset of the row, and decides hit, pinned miss or miss in every bank at once. While a pinned miss waits there, its valid bit follows later clears. The next rows enter the decision register when every lane in it has decided. A row reaches the decision register at the earliest one cycle after it was chosen and two cycles after its transfer was taken.

A miss writes the tag, marks the slot valid and filling, takes the free fill entry that its bank picked a cycle earlier, and puts a fetch job in its bank's queue. A miss waits while its bank has no free fill entry or a full job queue. The window count advances when the rows of the transfer with ``m_row_win_last`` have all decided.

The fetch job reads the row's beats in reads of one or two beats, two only from an even beat, so no read crosses a 128-byte boundary. Jobs are taken from the bank queues in turn, one read request per cycle. The tag holds the fill entry (bits 13..6) and the beat within the row (bits 5..0). Beats go into one queue per port, and the queue heads are written into the buffer, both in one cycle unless they fall in the same bank. A fill entry counts its beats, and the last beat clears the slot's filling bit. At most 256 beats may be requested and not yet written, which is also the reach of the two read trackers, so the queues cannot overflow.

Edge stage
----------

The edge stage takes one four-lane transfer from ``m_edge_*`` at a time and sends its edges as beats. A transfer waits until the row stage has finished the transfer's window. The rows of a layer decide the beat form, as the feature stream requires:

* INT8 rows of 128 bytes or fewer go up to four to a beat, and rows of up to 256 bytes up to two.
* Longer INT8 rows and every BF16 row go out as ``ceil(L / 256)`` chunks of 256 bytes, one beat each.

A beat starts at the transfer's next edge once that edge's slot is valid and no longer filling. Each following edge of the transfer joins the beat while all of these hold: the beat is below its limit, the edge before it did not end its destination run, the edge's slot is ready, and the edge's beats fall in banks that no earlier edge of the beat uses. The first edge that fails ends the beat, so edges stay in order, and a row still being filled stalls the stream until its beats arrive.

When the beat ends at the end of a run after one or two edges, the next run of the transfer joins it as a second destination in terms 2 and 3 (a pair beat) if the whole run fits. That run must end within its first two edges of the transfer, its slots must be ready, its banks must be free, and its destination must differ from the first in the lowest bit. The row must be INT8 with ``pad16(flen_in)`` of 16, 32, 64 or 128 elements, and the work unit must not be a hub piece. These rules come from the feature stream on the architecture page. Otherwise the next run starts the next beat, as before.

The buffer has sixteen banks of 512 beats (bank = buffer beat modulo 16). A row of ``L`` bytes at offset ``o`` in its first beat spans ``ceil((o + L) / 64)`` consecutive beats, which are always in different banks. A chunk reads the five beats from beat ``4 * chunk`` of its slot. Each bank is read by at most one edge per cycle, chosen from fixed masks, so no search is needed. Each term's beats are rotated by the row's offset, bytes past the end of the row are zeroed, and the term is placed at its 128-byte or 256-byte stride. The result is registered before ``m_feat_*``.

The window's slots are released when the last beat of its ``win_last`` transfer has been read. A marker goes out with zero data and no terms. A marker with ``IV_CLOSE`` retires its interval as it leaves the edge stage.

Items of a killed context are dropped instead of sent, its fill entries are freed, its queued fetch jobs are dropped and the credits of beats that will not arrive are returned. Its ``win_last`` transfers still advance the window count, after the row stage has reached that window. ``idle[c]`` is low while context ``c`` has an item in either stage, a fetch job or fill entry, or a half, and while either response queue holds any beat.

Throughput
----------

The edge stage sends one beat per cycle while rows hit or have arrived. A beat takes edges from one transfer only. With four edges of one run in a transfer, the beat holds all four when their rows fall in distinct banks. Rows of 128 bytes take an aligned pair of banks each, one of eight pairs, so four random rows find free banks with a probability of 0.41. An edge that does not fit ends the beat, and the rest of the transfer goes in the next beat, so a transfer of four edges of one run averages about 1.7 beats. A run boundary inside a transfer also splits it, unless the next run joins as the second destination of a pair beat.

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
     - 1.17
   * - scattered rows, misses
     - 0.9, set by the read requests
     - 0.97

The figures below come from ``make bench-unit_gather`` (test ``test_read_rate``). Each case is one interval of four work units of 64 destinations on the same rows of 128 INT8 bytes, sent as four-edge transfers with the output ready in 90% of cycles. The first work unit fetches the rows, and the three after it hit and are measured. The test fails below the stated rate.

.. list-table::
   :header-rows: 1

   * - Case
     - Terms per distinct row of a work unit
     - Stated rate (terms per cycle)
     - Measured
   * - dense: in-degree 0 to 32 over 128 rows
     - about 8
     - 2.0, set by transfers split at bank conflicts and run ends
     - 2.04
   * - sparse: in-degree 0 to 16 over 2,048 rows
     - about 1.1
     - 1.0
     - 1.91

Neither case reaches the 3.3 terms per cycle that the port-utilization target needs. The known issues say why.

The read path keeps at most 256 beats outstanding, which carries about 1.5 beats per cycle at a 170-cycle round trip, less than the 2 beats per cycle of both ports. Test ``test_throughput`` reports, without a target, the rate of one interval of four work units over 4,000 rows with a fixed 170-cycle memory, where most rows miss and the round trip dominates.

The requirements' port-utilization target is measured at the top level by ``make bench-top_targets`` (test ``test_port_utilization``), and its figure is given on the edge unit page.

Tests
-----

``make bench-unit_gather`` runs the unit bench with ``dv/checkers/bw_gather_checker.sv`` bound. The checker keeps its own record of which fill wrote each buffer beat, and fails any chunk read of a slot that its context did not fetch in its current interval, or of a beat that another fill wrote. It also checks that every edge leaves as its chunks or as one term of a beat, a pair beat's second run included, in arrival order.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_hits_within_interval``
     - three work units of one interval on the same rows: every row fetched once
   * - ``test_pins_and_lengths``
     - flen_in 500, 602, 1,000, 64, 1 and 1,024, output ready 30%, rows that share slots across windows
   * - ``test_geometry_and_isolation``
     - three contexts with the same rows and different data, two geometries, interleaved by interval
   * - ``test_interval_retire``
     - the third interval on a half fetches its rows again
   * - ``test_kill``
     - one context killed in mid-interval while another runs on, all 256 read credits and every fill entry back, then the context reopened
   * - ``test_reset_mid_traffic``
     - reset with fills and edges in flight, the memory reset with it, a row taken in the first cycle after reset
   * - ``test_throughput``
     - rows of 128 and 500 bytes that mostly miss, with a fixed 170-cycle memory, rate reported
   * - ``test_read_rate``
     - the stated terms per cycle above, every beat checked
   * - ``test_row_rate``
     - the stated rows per cycle above, every beat checked and every fetch counted
   * - ``test_pair_beats``
     - runs of one and two edges: pair beats are formed at flen_in 128 and 64 and never at 100, every beat checked

The bench sends rows as transfers of one to four ascending rows and edges as transfers of one to four edges, never across a window, and checks the data of every term of every beat. The first four also compare the number of row fetches with a model of the hit rules written from this page.

Not done
--------

* No read error response is applied on the gather unit bench (the edge bench applies one).
* The fill count is kept in the fill table (flops) rather than per slot in RAM.
* The outstanding-beat limit above keeps the read path below port rate.
* The response queues hold 256 beats each, because a bound on bank conflicts between the two ports is not proven, so each queue must take every outstanding beat.
* Rows that miss are looked up at about one per cycle, the rate of the read requests, because each bank queues only four fetch jobs.
* Fetch jobs leave the bank queues in turn, not in the order of their rows.
