bw_gather
=========

The gather unit keeps source feature rows in the 512 KB input buffer and sends every edge from ``bw_edge`` on to ``bw_agg`` together with its row. Rows that the current interval already fetched are reused. Other rows are read from the feat_in window through lane ``BW_RD_GATHER``. The unit is built from ``bw_gather`` (geometry, slot state, tags, fills, reads and response path) and ``bw_gather_read`` (buffer banks, edge stage and byte rotator).

Buffer geometry
---------------

The buffer holds 8,192 beats of 64 bytes. A row of ``L = flen_in * esize`` bytes covers ``R = ceil(L / 64)`` beats. The buffer is divided into ``N`` slots of ``S`` beats, where ``S`` is ``R`` when ``L`` is a multiple of 64 and ``R + 1`` otherwise, and ``N`` is the largest power of two with ``N * S <= 8192``, at most 4,096. Row ``r`` is kept in slot ``r mod N``, starting at beat ``slot * S``, exactly as it lies in memory. A row whose length is a multiple of 64 bytes starts on a beat, because ``x_in`` is 128-byte aligned, and any other row can start inside a beat and take ``R + 1`` beats. ``bw_edge`` uses windows of ``H = N / 2`` rows, so the rows of one window never share a slot.

.. list-table::
   :header-rows: 1

   * - ``S``
     - 1 to 2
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

The geometry is the same for the whole buffer. A row whose layer has another ``R`` waits at the head of the row stage until every window in flight has retired and no fill is outstanding. Then the geometry changes and every valid bit clears in the same cycle.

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
     - tag RAM, 4,096 x 43 bits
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

A row from ``m_row_*`` passes two registers. The first computes the slot and the byte offset ``x_in + row * flen_in * esize`` and reads the tag RAM. The second decides hit, pinned miss or miss. A tag written by the second register in the cycle the next row reads the same slot is forwarded. A miss writes the tag, marks the slot valid and filling, takes one of 128 fill entries and queues a fetch job. ``m_row_win_last`` advances the row stage's window count.

The fetch job reads the row's beats in reads of one or two beats, two only from an even beat, so no read crosses a 128-byte boundary. The tag holds the fill entry (bits 12..6) and the beat within the row (bits 5..0). Beats go into one queue per port, and the queue heads are written into the buffer, both in one cycle unless they fall in the same bank. A fill entry counts its beats, and the last beat clears the slot's filling bit. At most 256 beats may be requested and not yet written, which is also the reach of the two read trackers, so the queues cannot overflow.

Edge stage
----------

Edges and markers leave in the order they arrive. An edge waits until the row stage has finished the edge's window and the slot of its row is valid and no longer filling, so a row still being filled stalls the edge stream until its beats arrive. Then it sends ``ceil(flen_in * esize / 256)`` chunks, one per cycle. For chunk ``i`` the five beats that hold row bytes ``256 * i`` to ``256 * i + 255`` are read from eight banks of 1,024 beats (bank = buffer beat modulo 8, so five consecutive beats are always in different banks). The beats are rotated by the row's offset within its first beat and bytes past the end of the row are zeroed. The result is registered before ``m_feat_*``.

The window's slots are released when the last chunk of its ``win_last`` edge has been read. A marker goes out with zero data. A marker with ``IV_CLOSE`` retires its interval as it leaves the edge stage.

Items of a killed context are dropped instead of sent, its fill entries are freed, its fetch jobs are skipped and the credits of beats that will not arrive are returned. Its ``win_last`` edges still advance the window count, after the row stage has reached that window. ``idle[c]`` is low while context ``c`` has an item in either stage, a fetch job or fill entry, or a half, and while either response queue holds any beat.

Throughput
----------

The edge stage sends one 256-byte chunk per cycle while rows hit or have arrived. The read path keeps at most 256 beats outstanding, which carries about 1.5 beats per cycle at a 170-cycle round trip, less than the 2 beats per cycle of both ports.

The figures below come from ``make bench-unit_gather`` (test ``test_throughput``) with inputs offered every cycle, a ready sink and a fixed 170-cycle memory. Each case is one interval of four work units of 64 destinations with 0 to 16 in-edges each, over 4,000 source rows. They are measurements, not targets.

.. list-table::
   :header-rows: 1

   * - flen_in (INT8)
     - Output beats
     - Row fetches
     - Cycles
     - Output beats per cycle
   * - 128
     - 2,031
     - 1,646
     - 3,794
     - 0.54
   * - 500
     - 4,110
     - 1,812
     - 13,495
     - 0.30

Most rows miss in these cases, so the round trip dominates. A miss waits while its slot is pinned by an older window. A window spans up to ``H`` rows and the buffer has ``N = 2H`` slots, so the rows of a window usually collide with those of the window two before it, which keeps the misses in flight to about two windows.

The requirements' port-utilization target is measured at the top level by ``make bench-top_targets`` (test ``test_port_utilization``), and its figure is given on the edge unit page. In that case every source row fits in its own slot (``N`` = 2,048), so a row is fetched about once per interval, and the edge stream sets the pace rather than misses. The gather unit was not changed for it.

Tests
-----

``make bench-unit_gather`` runs the unit bench with ``dv/checkers/bw_gather_checker.sv`` bound. The checker keeps its own record of which fill wrote each buffer beat, and fails any chunk read of a slot that its context did not fetch in its current interval, or of a beat that another fill wrote. It also checks that every edge leaves as its chunks in arrival order.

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
     - the figures above

Every test checks the data of every chunk. The first four also compare the number of row fetches with a model of the hit rules written from this page.

Not done
--------

* No read error response is applied on the gather unit bench (the edge bench applies one).
* The fill count is kept in the fill table (flops) rather than per slot in RAM.
* The outstanding-beat limit above keeps the read path below port rate.
* The response queues hold 256 beats each, because a bound on bank conflicts between the two ports is not proven, so each queue must take every outstanding beat.
