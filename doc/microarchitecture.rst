Butwal-GNN microarchitecture
============================

This document describes the units of ``bw_gnn`` and the interfaces between them. The port lists in ``rtl/bw_*.v`` are authoritative for names and widths, and the codes and field positions come from ``rtl/bw_defs.vh``. Everything seen at the block's own ports is specified in the interface specification.

Conventions
-----------

Every stream is a valid/ready handshake: a transfer happens in a cycle where both are high, ``valid`` never waits for ``ready``, and the payload is stable while ``valid`` is high and ``ready`` is low. The exception is an offer of a killed context. It may be withdrawn in the cycle after its ``ctx_kill`` rises, and a memory request on a requester lane of ``bw_mpu`` already in the cycle in which it rises (see `bw_mpu`_). Streams named "no backpressure" have no ready: the receiver must accept a beat in every cycle. Every unit resets its control state synchronously with ``rst_n`` low and drives every ``valid`` and ``ready`` output low in reset. Context ids are 3 bits.

Kill and idle
~~~~~~~~~~~~~

``ctx_kill[c]`` is a level from ``bw_host``. It rises one cycle after the abort, fault or quiesce that causes it and stays high until software reopens the context. While it is high, every unit drops queued and in-flight work of context ``c`` (it may finish a beat already accepted), issues no new memory request for it, frees its buffers and clears their valid bits, and accepts and discards whatever still arrives for it. Every unit drives ``idle[c]`` high when it holds no state of context ``c``: nothing queued, nothing in flight, no buffer owned. ``idle`` is a registered level and may be high while the context runs between work units. ``bw_host`` shows the context quiesced when ``ctx_kill[c]`` and every unit's ``idle[c]`` are high.

Work-unit info
~~~~~~~~~~~~~~

``bw_cmd`` describes each work unit with one info vector (``BW_WUI_*`` fields in ``bw_defs.vh``), which rides along with the work unit's items through ``bw_edge``, ``bw_gather``, ``bw_agg``, ``bw_pipe`` and ``bw_comb`` to ``bw_post``, so no unit keeps a per-context copy of the descriptor.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``DESC``
     - the layer's 64-byte descriptor, word 0 in bits 31..0
   * - ``CTX``, ``RING_IDX``, ``LAYER_SEQ``
     - context, ring index of the descriptor, per-context layer sequence (owner tag)
   * - ``HALF``
     - aggregation-buffer half of the work unit's interval
   * - ``FIRST_VERTEX``, ``NUM_VERTEX``
     - destination vertices ``FIRST_VERTEX`` .. ``FIRST_VERTEX + NUM_VERTEX - 1`` (1..1,024)
   * - ``END_VERTEX``
     - one past the last vertex whose row this work unit finishes; a hub piece other than the last has ``END_VERTEX`` = its vertex
   * - ``IV_BASE``
     - first vertex of the interval; a row's offset in the half is ``v - IV_BASE``
   * - ``FIRST_EDGE``, ``NUM_EDGE``
     - real edges ``FIRST_EDGE`` .. ``FIRST_EDGE + NUM_EDGE - 1`` of the layer's rowidx array (for a sampled layer, sample slots of the vertices)
   * - ``HUB``, ``HUB_FIRST``, ``HUB_LAST``
     - the work unit is a piece of one hub vertex, its first piece, its last piece
   * - ``IV_FIRST``, ``IV_CLOSE``
     - first work unit of its interval; the interval closes after this work unit
   * - ``LAYER_LAST``
     - last work unit of the layer (``IV_CLOSE`` is also set)
   * - ``AGG_EST``, ``AGG_BOUND``
     - the aggregation estimate charged at dispatch, and whether it was the larger estimate
   * - ``DESC2``
     - the chained descriptor when ``DESC`` has ``mlp_next``, otherwise zero

Units
-----

bw_host
~~~~~~~

Holds the register file of the interface specification and drives the configuration buses (``cfg_*``, context-major: context ``c``'s field is the slice ``c * W +: W``; windows are ``(c * 4 + w) * W +: W``). A doorbell write of a legal tail gives a one-cycle ``db_valid`` with the context and the new tail. It keeps the first fault of each context from the five fault ports (a fault port has no ready and may fire every cycle), holds a fault of a later layer until the earlier layers have their records (``bw_cmd`` tags its faults with ``fault_layer`` and shows the layer of its descriptor and colptr reads on ``ring_layer`` and ``plan_layer``, ``bw_mpu`` names the lane on ``fault_lane`` and ``bw_rob`` the requester on ``fault_req``), raises ``ctx_kill``, and tracks quiesce. On ``done_valid`` from ``bw_post`` it writes the completion record through its write requester lane, and on its acknowledgement increments ``DONE_COUNT`` and sets ``IRQ.PENDING``. ``cq_room[c]`` is high while context ``c`` has at most two completions queued and no fault held. ``bw_cmd`` starts a layer's first work unit only while it is high, and because a layer starts only after the previous layer's done, at most two more completions can reach the four-entry queue after ``cq_room`` falls, so a completion is never dropped.

bw_cmd
~~~~~~

Fetches descriptors of each open context from its ring (reads of the graph window through requester lane ``BW_RD_RING``), validates them and keeps one current layer per context. The planner streams colptr through lane ``BW_RD_PLAN`` and fills a small work-unit queue per context. The scheduler dispatches work units on ``m_wu_*`` by weighted deficit round-robin, skipping contexts with ``wr_debt`` set and read-limited contexts whose free beats (``rd_avail`` from ``bw_marb``) do not cover the head's need, and only when ``bw_edge`` is ready (a free edge slot). Each load of a work unit sends its read bound on ``m_resv_*`` one cycle later, and each retire report is followed one cycle later by ``m_refund_*``, the bound still reserved by the context's work units in flight. The first work unit of an interval also needs a free half (``half_free``), of a context with a write rate (``cfg_wr_rate``) also that no half holds an interval of its own, and is accompanied in the same cycle by ``m_ivopen_valid`` with the half and info, which ``bw_pipe`` and ``bw_comb`` take without backpressure. A layer's first work unit waits until ``done_valid`` for the previous layer of that context, and while ``cq_room`` of the context is low. ``s_retire_*`` from ``bw_agg`` reports each finished work unit's aggregation estimate and measured cycles, in dispatch order, and is taken without backpressure. The charge and read bound of the retired unit are taken from ``BW_WUI_CHARGE`` and ``BW_WUI_RD_BEATS`` of the ``m_wudone_info`` that ``bw_agg`` drives in the same cycle. ``BW_WUI_DESC2`` carries the chained descriptor of a layer with ``mlp_next``, and zero otherwise. Work of a killed context never retires. ``s_progress_ctx`` and ``s_progress_done`` from ``bw_agg`` count the engine cycles done on the work unit at the head of the engine, so the in-flight limit counts what each unit in flight still owes.

bw_edge
~~~~~~~

Takes a work unit into one of eight slots, fetches its colptr slice, rowidx, coef or sidx and selfcoef through lane ``BW_RD_EDGE``, checks them (faults ``SLICE``, ``ROW_RANGE``, ``ROW_ORDER`` on its fault port), and forms shard windows over source rows. Window height ``H`` is set by the input-buffer geometry (``N / 2`` slots, see ``bw_gather``). For each window it sends the distinct source rows on ``m_row_*`` (``m_row_win_last`` on the transfer that holds the window's last row), except that in an interval of a layer with ``nv`` at most ``H`` a row already sent by an earlier work unit of the interval is not sent again (at least one row per window is always sent), and the window's edges on ``m_edge_*``, grouped by destination column in ascending column and, within a column, in ascending source row with the self edge placed at its row. Every work unit ends with exactly one marker item on the edge stream (``m_edge_marker`` high, other edge fields unused), also for a work unit that has no edge at all.

.. list-table::
   :header-rows: 1

   * - Edge field
     - Meaning
   * - ``src``, ``dst``
     - source row, destination offset in the interval (``v - IV_BASE``)
   * - ``coef``, ``self``
     - the edge's 16-bit coefficient (Q1.15 or BF16), or for the self edge (``self`` high) the ``selfcoef`` entry under SUM_COEF and ``self_weight`` under SUM; unused under MEAN, MAX, MIN and for real edges under SUM
   * - ``run_first``, ``run_last``
     - first and last edge of this destination's run in the current window
   * - ``dst_first``, ``dst_last``
     - first and last term of this destination in the work unit
   * - ``win_last``
     - last edge of the window; the window's input-buffer slots are released after it

The edge stream moves up to four edges per transfer (``BW_EDGE_LANES``). ``m_edge_count`` gives the number of edges in the transfer (1 to 4, or 0 for a marker), lane ``i`` of every per-edge field is the slice ``i * W +: W``, and lanes 0 .. ``count - 1`` are consecutive edges of the order above. A transfer never holds edges of two windows or two work units, so ``m_edge_win_last`` and ``m_edge_info`` are one per transfer, and ``win_last`` refers to the transfer's last edge. A transfer may hold edges of several destinations. ``bw_edge`` must sustain four edges per cycle on dense and on sparse work units. It nearly reaches that on the dense case and far less on sparse work units, where a transfer that never holds two windows sets the bound, and the column pass of a work unit does not overlap the windows of the previous one (see the known issues).

The row stream moves up to four rows per transfer (``BW_ROW_LANES``). ``m_row_count`` gives the number of rows (1 to 4), row ``i`` of ``m_row_index`` is the slice ``i * BW_VTX_W +: BW_VTX_W``, and rows 0 .. ``count - 1`` are distinct rows of one window in ascending order. A transfer never holds rows of two windows or two work units, so ``m_row_win_last`` (the window's last row is the transfer's last row) and ``m_row_info`` are one per transfer. ``bw_gather`` takes a transfer whole, and how many rows it looks up per cycle is its own choice.

A row in ``m_row_*`` of a window is always sent before the first edge that uses it. The two streams are independent handshakes and ``bw_gather`` may hold either.

bw_gather
~~~~~~~~~

Fetches each distinct row that misses in the input buffer through lane ``BW_RD_GATHER`` (reads of one or two beats at 128-byte alignment, feat_in window), and passes every edge with its feature row to ``bw_agg`` on ``m_feat_*``. Tags and valid bits follow the architecture, so a context only ever hits on rows it fetched itself within the current interval. The buffer geometry is buffer-wide and is given on the unit page.

The feature stream carries beats of up to 512 bytes. A beat holds either several whole rows of consecutive edges or one 256-byte chunk of one row. Which form a layer uses depends only on its format and row length ``L = flen_in * esize``:

.. list-table::
   :header-rows: 1

   * - Layer
     - Terms per beat
     - Term ``t`` of the beat
   * - INT8, ``L <= 128``
     - 1 to 4
     - bytes ``128 * t`` .. ``128 * t + 127`` of ``m_feat_data``
   * - INT8, ``128 < L <= 256``
     - 1 or 2
     - bytes ``256 * t`` .. ``256 * t + 255``
   * - INT8 with ``L > 256``, and every BF16 layer
     - 1
     - chunk ``m_feat_chunk`` of the row, bytes ``256 * chunk`` .. of the row in bytes 0 .. 255

``m_feat_terms`` gives the number of terms (0 for a marker). Every row is realigned to the start of its place, and bytes past the row's end and places past the last term are zero. A chunked row goes out as ``ceil(L / 256)`` beats (``m_feat_chunk`` 0, 1, ...; ``m_feat_chunk_last`` on the last). A beat of several terms has chunk 0 and ``m_feat_chunk_last`` high.

The first ``m_feat_terms`` terms of a beat are consecutive edges of one destination run: no term but the first has ``run_first`` and no term but the last has ``run_last``. ``m_feat_dst``, ``m_feat_run_first`` and ``m_feat_dst_first`` belong to the first term, ``m_feat_run_last`` and ``m_feat_dst_last`` to the last. ``m_feat_src``, ``m_feat_coef`` and ``m_feat_self`` are per term, term ``t`` at ``t * W +: W``. How many terms a beat holds is left to ``bw_gather`` and carries no meaning, because ``bw_agg`` gives the same result for any split. Markers pass through with ``m_feat_marker`` high and no data. Edges leave in the order they arrived.

A beat with ``m_feat_pair`` high also carries the first edges of the next run, of another destination, in terms 2 and 3 (``m_feat_pair_terms`` of them, 1 or 2). That run starts in the beat, and ``m_feat_pair_dst``, ``m_feat_pair_dst_first``, ``m_feat_pair_dst_last`` and ``m_feat_pair_run_last`` are its destination and flags. When ``m_feat_pair_run_last`` is low, the run goes on in the next beat of the stream, which starts with its next edge at term 0 (``m_feat_run_first`` low). A pair beat is formed only when all of these hold:

* the layer is INT8 and ``pad16(flen_in)`` is 16, 32, 64 or 128 elements,
* the work unit is not a hub piece,
* the first run holds at most two terms and ends in the beat (``m_feat_run_last`` high),
* the two destinations differ in their lowest bit.

The last rule puts the two rows of a pair on disjoint banks of the aggregation buffer and of every per-vertex RAM that is banked by parity. The order of edges is kept, so every destination still adds its terms in summation order. A beat never holds edges of two windows, so two runs of one destination never share a beat. Because the second run can go on, a run may start at term 0 or at term 2 of a beat, and a run of ``n`` terms leaves at most one place of the beats it takes empty when ``n`` is odd.

bw_agg
~~~~~~

Applies each beat's terms to the accumulators of their destination with the arithmetic of the interface specification, in summation order. BF16 beats of rows of up to 256 elements first pass a reorder window of 32 entries, which interleaves up to three destination runs of one work unit so that the three-stage adder is kept busy while each run keeps its edge order. At ``run_first`` without ``dst_first`` it reads the partial row from ``bw_pipe`` (``m_pr_*``, 256 elements from element ``m_pr_first``, answer on ``s_pr_valid`` in request order, no backpressure). At ``run_last`` it writes the row back (``m_pw_*``, data lane ``i`` is element ``m_pw_first + i``, ``m_pw_mask`` bit ``g`` enables elements ``16g`` .. ``16g + 15`` of the lanes), with ``m_pw_final`` and the term count on the write that ends ``dst_last``. A hub piece that is not the last keeps its row in the context's carry slot instead of writing it, and the next piece starts from the carry slot. A pair beat reads both partial rows in one request (``m_pr_pair``, the second row in elements 128 .. 255 of the answer) and writes both rows in one transfer (``m_pw_pair``, the second row in lanes 128 .. 255, enabled by ``m_pw_mask`` bits 8 .. 15, with its own final flag and count). A second run that goes on writes nothing from the pair beat, and its row is written by the later beat that ends it, in lanes 0 .. 127. On each marker it reports ``m_wudone_*`` to ``bw_pipe`` (after the work unit's last row write is accepted) and ``m_retire_*`` to ``bw_cmd``. Elements are 32-bit: INT32 (Q16.15 or the MEAN integer sum) in INT8 layers, binary32 in BF16 layers.

bw_pipe
~~~~~~~

Owns the two halves. ``s_ivopen`` marks a free half aggregating for the interval's owner (context and layer sequence) and clears its touched mask. Rows are stored padded to 16 elements, 32 bits each. A row not written since the interval opened reads as zero with a count of zero. On ``s_wudone`` with ``IV_CLOSE``, the half becomes ready, and ready halves go to ``bw_comb`` on ``m_iv_*`` in the order their intervals opened, with the info of the closing work unit (so ``END_VERTEX`` ends the interval). ``bw_comb`` reads 64 elements of one row per request (``s_cr_group`` selects elements ``32g`` .. ``32g + 31`` on ``m_cr_data`` and ``32g + 32`` .. ``32g + 63`` on ``m_cr_data_upper``, each granule past the row zero, and ``s_cr_hidden`` selects the hidden row of a chained layer) and gets the row's term count with it (0 for a hidden row), in request order with no backpressure. Every ``s_cr_*`` and ``m_cr_*`` port has two lanes, one per side of ``bw_comb``, and lane ``h`` reads only half ``h``, so both halves can be read in the same cycle. Each lane answers its own requests in order. ``bw_post`` writes hidden rows on ``s_hw_*`` into a combining half owned by the writer's context, apart from the aggregated rows. ``s_release`` returns a half to free. A half being combined is freed only by ``s_release``, also when its owner is killed, and ``bw_comb`` releases every half it took once its reads are answered. Aggregating and ready halves of a killed owner are freed by ``bw_pipe`` at once, except a ready half that ``bw_comb`` takes on ``m_iv`` in the cycle the kill rises, which becomes combining and waits for its release. A partial-row read sees every row write accepted in an earlier cycle. A row write or partial read with ``s_pw_pair`` or ``s_pr_pair`` carries a second row in lanes 128 to 255, for rows of at most 128 elements and two vertices that differ in the lowest bit. Every access is checked against the half's owner and state. ``half_free[h]`` is high while half ``h`` is free.

bw_comb
~~~~~~~

Takes a ready interval, fetches the layer's weights and bias through lane ``BW_RD_COMB`` (weights window) unless its weight-buffer half already holds them for that owner (a matrix that fits one pass may load as soon as ``s_ivopen`` names its interval, while the other half holds another context's interval), reads rows through the input stage (MEAN scaling, aggregation requantization or BF16 rounding), multiplies them in the systolic array and sends one beat per vertex and 64-wide output tile on ``m_tile_*``: ``m_tile_col`` is the first output column, lane ``j`` of ``m_tile_data`` is column ``col + j`` (INT32 or binary32), ``m_tile_bias`` the bias of the same columns, and lanes at or past ``flen_out`` are zero. ``m_tile_iv_last`` marks the last beat of the interval (of each pass of a chained layer), and ``m_tile_pass`` is high in the second pass. Vertices of an interval go out in ascending order within a pass. It releases the half when it has read every row of it, except between the passes of a chained layer.

Every ``m_tile_*`` port has two lanes, one per ``bw_pipe`` half, each a stream with its own valid and ready, and the beats of an interval leave on the lane of its half. The systolic array runs joined under one side or split into one pair per side, in INT8 or BF16 on each pair, so the two streams carry beats of two contexts at once, in either format. Two intervals of one context never overlap: the younger one's first beat is offered only after the older one's last beat has been taken, on whichever lane it was. ``m_release_*`` stays one port, and a release of each side in the same cycle is sent one cycle apart.

bw_post
~~~~~~~

Applies bias, requantization, activation and BF16 rounding, coalesces output rows into write bursts through its write requester lane (feat_out window, bursts of at most 16 beats within 1 KB of the offset, byte strobes for partial beats), and counts the layer's outstanding writes. After the beat with ``m_tile_iv_last`` of an interval whose info has ``LAYER_LAST``, and once every write of the layer is acknowledged (``s_wb0_*`` or ``s_wb1_*``, no backpressure), it reports ``m_done_*`` for one cycle. Readout rows are written before the completion.

The 64 KB output buffer has two regions of 32 KB that drain independently. A group goes into a region its context already holds, otherwise into an empty one, and no burst of a context is started while ``wr_debt`` of that context is high, so a context whose writes are throttled holds only its own region and the other context's groups drain past it. Each tile stream has an input front of its own, and the lanes take the beats of the two fronts in turn, so a stream that cannot go on (for example a context in write debt whose region is full) stops only itself. Beats of one context leave the fronts in the order they arrived, and every per-interval state is kept per ``HALF``. The hidden-row port ``m_hw_*`` and ``m_hdone_*`` serve chained layers (below).

Chained layers
~~~~~~~~~~~~~~

A layer whose ``DESC`` has ``mlp_next`` is combined twice per interval. In the first pass ``bw_comb`` uses the weights and bias of ``DESC`` and sends its tile beats with ``m_tile_pass`` low. ``bw_post`` applies the post processing of ``DESC`` and, instead of writing memory, writes each hidden row into the interval's own half on ``m_hw_*`` (element ``m_hw_first + i`` in lane ``i``, ``m_hw_mask`` bit ``g`` enabling lanes ``16g`` .. ``16g + 15``, INT8 values sign-extended to 32 bits, BF16 values as binary32 with the low 16 bits zero). When the last hidden write of the interval has been accepted, it pulses ``m_hdone_valid`` with the half (``s_hdone_valid`` and ``s_hdone_half`` at ``bw_comb``). ``bw_comb`` then runs the second pass over the hidden rows (``s_cr_hidden`` high on its row reads) with the weights and bias of ``DESC2`` and ``m_tile_pass`` high, and ``bw_post`` applies the post processing, readout and output window fields of ``DESC2``. ``bw_pipe`` keeps the hidden rows of a half apart from its aggregated rows, and a half holds both because ``V_MAX`` counts ``pad16(hidden)``. A kill of the owner ends the wait for ``m_hdone_valid``.

bw_mpu
~~~~~~

Each requester lane is checked against the window it names: the bus address is ``base * 64 + offset``, and the access passes when ``offset / 64 + beats <= len``. A passing request goes on with its bus address, the context's QoS and StreamID. A failing one is consumed and dropped (for a write, its data beats too) and reported on the fault port with ``WINDOW``. Write lanes always use the feat_out window. Requests of a killed context are consumed and dropped without a fault. A lane stores nothing of a request in a cycle in which its ready is low, so a request withdrawn before it is taken leaves nothing behind, and a requester may withdraw a killed context's request as soon as the kill is high. ``bw_edge`` withdraws its graph read in that cycle, ``bw_comb`` and ``bw_post`` hold their requests for one cycle more, and the descriptor, colptr and feature reads and the completion record are held until taken. Write data beats are never withdrawn, because a burst that has been taken owes all of its beats.

.. list-table::
   :header-rows: 1

   * - Lane
     - Requester
     - Class
   * - read 0 (``BW_RD_RING``)
     - descriptors
     - 0
   * - read 1 (``BW_RD_PLAN``)
     - planner colptr
     - 0
   * - read 2 (``BW_RD_EDGE``)
     - colptr, rowidx, coef, sidx, selfcoef
     - 0
   * - read 3 (``BW_RD_GATHER``)
     - input features
     - 1
   * - read 4 (``BW_RD_COMB``)
     - weights and bias
     - 2
   * - write 0 (``BW_WR_POST``)
     - output and readout rows
     - 3
   * - write 1 (``BW_WR_HOST``)
     - completion records
     - 3

bw_marb
~~~~~~~

Chooses each request's port by ``^(addr[38:7] & PORT_MASK)``, forms batches per port and issues at most one read or write request per port per cycle to the trackers, in class order within a batch, rotating banks within a class, with aging. The requester lane index is passed on as ``req``. Write data follows its burst to the same port, in the order the bursts were issued on that port. Token buckets count beats of both ports per context. The read bucket also counts the beats reserved through ``s_resv_*`` and cut back through ``s_refund_*``, reports the free beats on ``rd_avail`` and holds ring, plan and weight reads while fewer than 12 are free. Edge and gather reads and all writes are never held. The write bucket drives ``wr_debt``. While ``cfg_open`` of a context is low, both its buckets are held at their depths.

bw_rob
~~~~~~

One per port. Allocates a slot and an AXI ID per read, issues AR, and routes every returning beat to ``m_rsp_*`` with the lane, context, tag and beat index (0 or 1) of its read, with no backpressure. An error response is delivered with ``m_rsp_err`` and faults the slot's context with ``RD_ERR`` and the read's address. Beats of a killed context are discarded and their slots freed as they return. Writes: issues AW and W, routes each B response to ``m_wb_*`` with the lane, context and tag of the burst, faults ``WR_ERR`` on an error, finishes a killed context's output burst with zero strobes, and drops a completion record that it takes after the record's context is killed, so the record is neither written nor counted. Read beats on ``m_rsp_*`` keep the port's arrival order.

Clock gate
~~~~~~~~~~

``bw_clock_gate`` is the clock-gate wrapper. Its latch is open while ``clk`` is low and holds ``en | test_en``, and ``gclk`` is ``clk & latch``. ``bw_gnn`` does not instantiate it.
