Butwal-GNN interface specification
===================================

Butwal-GNN runs graph neural network layers for eight hardware contexts. Software opens a context with register writes, places 64-byte layer descriptors on that context's ring in memory, and rings a doorbell. The block reads the graph in CSC form, aggregates neighbor feature rows, multiplies the aggregated rows by the layer's weight matrix, applies bias, requantization and activation, writes the output rows, writes a completion record and raises the context's interrupt line. This document gives everything that is seen at the ports and registers. It is the reference for the testbench and the reference model.

Ports
-----

The block has one clock and one synchronous active-low reset. Every AXI signal follows the AXI4 and AXI4-Lite protocols.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 425 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_*``
     - slave
     - 16-bit address, 32-bit data
     - AXI4-Lite register port (AW, W, B, AR, R channels, ``awprot`` and ``arprot`` ignored)
   * - ``m_axi0_*``, ``m_axi1_*``
     - master
     - 48-bit address, 512-bit data, 5-bit ID
     - AXI4 memory ports, INCR bursts only
   * - ``m_axiN_awuser``, ``m_axiN_aruser``
     - out
     - 16
     - StreamID of the requesting context
   * - ``m_axiN_awqos``, ``m_axiN_arqos``
     - out
     - 4
     - QoS of the requesting context
   * - ``irq[7:0]``
     - out
     - 8
     - Level interrupt, one per context

Each memory port carries ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awqos``, ``awuser``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``, ``arqos``, ``aruser``, ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid`` and ``rready``. ``axsize`` is always 6 (64 bytes), ``axburst`` is INCR, ``axcache`` is 4'b0011 and ``axprot`` is 3'b000.

Memory transactions
~~~~~~~~~~~~~~~~~~~

A read is one or two beats (``arlen`` 0 or 1). Every read starts on a 64-byte boundary and a two-beat read on a 128-byte boundary, so no read crosses a 128-byte boundary. A write burst is 1 to 16 beats, starts on a 64-byte boundary and never crosses a 1 KB boundary. Partial beats carry byte strobes. ``rready`` and ``bready`` are held high outside reset, because every requester accepts its beats at port rate.

Each port has at most 128 reads outstanding, over 32 read IDs. Beats of different IDs may be interleaved. Read data of one ID must return in the order of its requests, as AXI requires. An ``rresp`` or ``bresp`` of SLVERR or DECERR faults the context that issued the transaction.

The port of every request is the XOR reduction of ``addr[38:7] & PORT_MASK``. With the reset mask the ports interleave every 128 bytes. Both ports may serve any context. The mask is applied when the arbiter accepts a request, so requests accepted before a write of ``PORT_MASK`` keep the port of the old mask and may leave on it after the write's response. There are at most 21 such reads and 5 such bursts per port, the arbiter's 20 read entries and 4 write-queue bursts of that port and one request in the tracker's input register.

Order of requests at a port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every request belongs to a class, by the window it addresses and the unit that issues it: edge reads (ring, colptr, rowidx and coefficients, class 0), feature reads (class 1), weight and bias reads (class 2) and output writes, completion records included (class 3). The port and the bank (``{^(addr[38:7] & BANK_MASK1), ^(addr[38:7] & BANK_MASK0)}``) of a request are fixed when the block accepts it from its requester, so a mask written later applies only to requests accepted after the write.

Each port holds up to 20 reads (4 from each of its five read requesters) and 4 write bursts. A request is pending from the cycle after the block accepts it until its port chooses it. In each cycle the port chooses at most one request, in this order, and hands it to its tracker:

1. A request it chose earlier that the tracker has not taken. It stays chosen until it is taken.
2. Any request pending for ``AGING`` cycles or more, reads before writes.
3. Otherwise the current batch in class order (0, 1, 2, 3).

A batch is every request that is pending when the previous batch has nothing left to issue, which is the cycle after the tracker takes the last request of the previous batch. In that cycle the port chooses among all pending requests by the same order. Requests that arrive during a batch wait for the next one. An ``AGING`` of 0 removes classes and batches. Writes of one port are issued in the order they were accepted.

Within a class the port rotates over the four banks. A read chosen by class order goes to the first of the banks b + 1, b + 2, b + 3 and b (modulo 4) that holds a read of its class in the batch, where b is the bank of the read taken just before it on AR of the same port, or 0 after reset. The rotation continues from one batch to the next and from one class to the next, and an aged read moves it like any other. A read of a killed context that the tracker drops never reaches AR but still moves the rotation.

The queue of a port holds at most 12 pending reads of class 0 (4 each from the descriptor fetch, the planner's colptr reads and the graph reads of ``bw_edge``), 4 of class 1, 4 of class 2 and 4 bursts of class 3. A requester's next read is taken only when its 4 entries have room on both ports, so while one port is stalled a requester that has filled its share there stops on the other port too.

A request that its port has chosen is no longer pending, and requests of one kind leave on AR or AW in the order they were chosen. A port holds at most these chosen requests that are not yet taken on AR or AW:

* the read offered on AR, and 2 more reads behind it,
* the burst offered on AW, and 1 more burst behind it,
* 1 read or burst that the tracker has not taken.

The tracker takes a read while it has room behind AR and fewer than 128 reads outstanding, those behind AR included, and a burst while it has room behind AW, fewer than 4 bursts whose data it has not taken in full and fewer than 32 bursts waiting for their response. A chosen request that the tracker does not take stops its port, and no request of either kind is chosen until it is taken. A read held on AR therefore stops every write that the port would choose after the third read behind the one waiting on AR, and AW offers only the bursts chosen before that read. In the same way a burst held on AW stops every read that the port would choose after the second burst behind the one waiting on AW.

Because the pending requests are not visible at the ports, a test can check the order only where it knows what was pending, for example after holding ``arready`` and ``awready`` low for long enough that every requester has filled its share of the queue. At the release, set aside the read and the burst offered, the next 3 reads taken on AR and the next 2 bursts taken on AW. At most 4 of these 5 were chosen before the release, and they leave in any class order and in any order of age. The other reads leave as the rest of the batch in progress at the release, in class order, followed by the batch of everything pending when that batch has nothing left to issue, in class order. The batch in progress may have formed during the stall, in the cycle after the tracker took the last request of the batch before it, and it then holds only what was pending in that cycle. Every read pending at the release leaves in these two batches, unless it is aged or its context's read bucket holds it. The rule that aged reads go before writes applies to every request after those set aside.

Reset
~~~~~

While ``rst_n`` is low, no port accepts or issues a transfer: every ``valid`` and ``ready`` output is low. A reset clears every context to closed, every register to its reset value, every count, fault and interrupt, and every buffer's valid and owner state. RAM contents are not cleared and are never read before they are written again.

The first cycle after ``rst_n`` rises accepts a register access: a request presented while ``rst_n`` rises is accepted at the latest on the second rising edge of ``clk`` that samples ``rst_n`` high, because the ready outputs are registers held low in reset. The memory ports must be reset together with the interconnect and memory behind them, because an AXI transaction cannot be abandoned: a burst or read that was outstanding at reset would otherwise complete against a later transaction. Software that resets the block alone must first set ``QUIESCE`` and wait for ``QSTATUS.ALL_IDLE``.

Contexts
--------

A context is open while ``CTRL.ENABLE`` is set (``STATUS`` bit 0) and closed while it is clear, as it is after reset. Software writes its configuration registers and then sets ``CTRL.ENABLE``. Configuration registers (scheduling, StreamID, windows, token buckets, ring and completion queue) can be written while the context is closed. A write to them while the context is open has no effect and returns SLVERR.

An open context fetches descriptors from its ring between its head and tail, runs each layer in ring order, and for each completed layer writes a completion record, increments ``DONE_COUNT`` and sets ``IRQ.PENDING``.

A context is killed by an abort (a write of 1 to ``CTRL.ABORT`` while it is open), by a fault when it is raised (see `Faults`_), by ``QUIESCE``, or by clearing ``CTRL.ENABLE`` while it is open (no fault code is recorded then). A killed context fetches nothing, dispatches nothing, and every unit drops its work and frees its buffers. ``STATUS.QUIESCED`` is set when no unit holds work of the context and neither memory port has a transaction of it outstanding. This happens within 1,500 cycles of the kill, plus any time the memory holds a request or response of the context, while other contexts keep running. A quiesced context is reopened by clearing ``CTRL.ENABLE`` and setting it again, which also clears its fault, ``DONE_COUNT``, its ring head and tail. A 0-to-1 write of ``CTRL.ENABLE`` takes effect only when the context was never opened since reset or is quiesced, and never while ``QUIESCE.REQ`` is set; otherwise it has no effect and returns OKAY. ``STATUS`` bit 2 is set for a context that was never opened and for a killed context whose units have all been idle for two consecutive cycles. Nothing a killed context left behind is readable by the context that is reopened in its place.

Register map
------------

All registers are 32 bits wide at 4-byte aligned addresses, and address bits 1 and 0 are ignored. A read of an address that is not listed returns zero with OKAY. Bits outside the listed fields read as zero and are ignored on write, unless this document says that a register uses the whole written value. A write to a read-only register or to an unlisted address has no effect and returns OKAY. Byte strobes are ignored: every write writes the whole register.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x42570100
     - Block identifier
   * - 0x0004
     - ``QUIESCE``
     - RW
     - 0
     - [0] ``REQ``: while set, every context is killed and no context can be opened
   * - 0x0008
     - ``QSTATUS``
     - RO
     - 0x000001FF
     - [7:0] per-context quiesced or closed, [8] ``ALL_IDLE``: every context quiesced or closed
   * - 0x000C
     - ``QUANTUM``
     - RW
     - 1024
     - [15:0] DRR quantum ``Q`` in engine cycles per unit of weight, 1..65535 (a written 0 is stored as 1)
   * - 0x0010
     - ``WU_CAP``
     - RW
     - 4096
     - [12:0] edge terms per work unit; the whole written value is clamped to 16..4096
   * - 0x0014
     - ``PORT_MASK``
     - RW
     - 0x00000001
     - [31:0] address bits 38..7 that select the port
   * - 0x0018
     - ``BANK_MASK0``
     - RW
     - 0x00000002
     - [31:0] address bits 38..7 that form bank bit 0
   * - 0x001C
     - ``BANK_MASK1``
     - RW
     - 0x00000004
     - [31:0] address bits 38..7 that form bank bit 1
   * - 0x0020
     - ``AGING``
     - RW
     - 512
     - [15:0] cycles after which a pending memory request goes ahead of its batch
   * - 0x0028
     - ``IRQ_STATUS``
     - RO
     - 0
     - [7:0] ``IRQ.PENDING`` of every context

``WU_CAP``, ``QUANTUM``, the masks and ``AGING`` may be written at any time. Offset 0x0024 is unlisted. A new ``WU_CAP`` applies from the next layer that starts planning, ``QUANTUM`` from the next cycle, and the masks and ``AGING`` from the cycle after that.

Context registers
~~~~~~~~~~~~~~~~~

Context ``c`` has its block at 0x1000 + 0x100 * c. Offsets below are within the block. Registers marked config are writable only while the context is closed.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE`` (a 0 to 1 write opens the context), [1] ``ABORT`` (write 1 to kill, reads 0). A write with ``ABORT`` set aborts an open context (fault code ``ABORT``), and ``ENABLE`` takes the written value.
   * - 0x04
     - ``STATUS``
     - RO
     - 0x4
     - [0] open, [1] killed, [2] quiesced or closed, [3] busy (a descriptor is fetched and not completed), [15:8] fault code
   * - 0x08
     - ``DONE_COUNT``
     - RO
     - 0
     - [31:0] layers completed since the context was opened
   * - 0x0C
     - ``FAULT``
     - RO
     - 0
     - [7:0] first fault code since the context was opened
   * - 0x10
     - ``FAULT_ADDR_LO``
     - RO
     - 0
     - [31:0] fault address bits 31..0
   * - 0x14
     - ``FAULT_ADDR_HI``
     - RO
     - 0
     - [15:0] fault address bits 47..32
   * - 0x18
     - ``SCHED``
     - config
     - 0x00000001
     - [7:0] ``WEIGHT`` 1..255 (0 reads and acts as 1), [11:8] ``QOS``
   * - 0x1C
     - ``STREAM``
     - config
     - 0
     - [15:0] StreamID driven on AxUSER
   * - 0x20 + 0x10 * w
     - ``WIN_BASE_LO``
     - config
     - 0
     - [31:0] window ``w`` base in 64-byte granules, bits 31..0; bits [5:0] read as zero
   * - 0x24 + 0x10 * w
     - ``WIN_BASE_HI``
     - config
     - 0
     - [9:0] window base in granules, bits 41..32
   * - 0x28 + 0x10 * w
     - ``WIN_LEN``
     - config
     - 0
     - [31:0] window length in 64-byte granules
   * - 0x60
     - ``RD_TB``
     - config
     - 0x02000010
     - [5:0] read rate in beats per 16 cycles (0 means unlimited), [31:16] depth in beats, 32..65535 (a written depth below 32 is stored as 32)
   * - 0x64
     - ``WR_TB``
     - config
     - 0x02000010
     - [5:0] write rate in beats per 16 cycles (0 means unlimited), [31:16] depth in beats
   * - 0x68
     - ``RING_BASE``
     - config
     - 0
     - [31:0] byte offset of the ring in the graph window; bits [5:0] read as zero
   * - 0x6C
     - ``RING_SIZE``
     - config
     - 1
     - [15:0] ring entries, 1..65535 (0 reads back as 0 and acts as 1)
   * - 0x70
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] doorbell: index of the entry after the last posted descriptor
   * - 0x74
     - ``RING_HEAD``
     - RO
     - 0
     - [15:0] index of the next descriptor to fetch. A descriptor whose check or read response faults the context counts as fetched. The index keeps its value after a kill or a close until the reopen clears it.
   * - 0x78
     - ``CQ_BASE``
     - config
     - 0
     - [31:0] byte offset of the completion queue in the feat_out window; bits [5:0] read as zero
   * - 0x7C
     - ``CQ_SIZE``
     - config
     - 1
     - [15:0] completion-queue entries of 64 bytes, 1..65535 (0 reads back as 0 and acts as 1)
   * - 0x80
     - ``IRQ``
     - W1C
     - 0
     - [0] ``PENDING``: set by a completion or a fault, cleared by writing 1
   * - 0x84
     - ``IRQ_EN``
     - RW
     - 1
     - [0] enables ``irq[c]``

The windows are graph (w = 0), feat_in (1), weights (2) and feat_out (3). A window base is 4 KB aligned. A window must end at or below the top of the 48-bit address space (``WIN_BASE + WIN_LEN <= 2^42`` granules). A ``CTRL.ENABLE`` write that would open a context with a window past the top is answered with SLVERR and the context stays closed, so no access of such a window reaches a port. ``irq[c]`` is ``IRQ.PENDING & IRQ_EN``.

The doorbell
~~~~~~~~~~~~

A write of ``RING_TAIL`` while the context is open posts the descriptors from the current tail up to the new tail, modulo ``RING_SIZE``. A tail at or beyond ``RING_SIZE`` (the whole 32-bit written value is compared) faults the context with ``RING_TAIL`` and the written value as the fault address. A write while the context is closed or killed is ignored. The head passes the tail only by fetching; software must not post more than ``RING_SIZE`` - 1 descriptors ahead of the head, and the head and tail are equal when the ring is empty.

Windows
~~~~~~~

Every memory access is checked against one window of its context before it reaches a port. Descriptor pointers and ring and completion-queue bases are byte offsets into their window, and the bus address is the window base plus the offset. An access passes when every 64-byte beat it touches lies inside the window, that is when ``floor(offset / 64) + beats <= WIN_LEN``. A row that ends in the middle of the window's last beat therefore passes, and bytes of that beat past the row are read but unused. A failing access is not issued and faults the context with ``WINDOW``. A row or array is read as several requests of one or two beats, and ``WINDOW`` reports the bus address of the first failing request, which is 64-byte aligned. No read of the feat_out window is ever issued.

.. list-table::
   :header-rows: 1

   * - Access
     - Window
   * - descriptors, colptr, rowidx, coef, sidx, selfcoef
     - graph
   * - input feature rows
     - feat_in
   * - weights and bias
     - weights
   * - output rows, readout row, completion records
     - feat_out (the only writable window)

Descriptors
-----------

A descriptor is 64 bytes, little-endian, as sixteen 32-bit words at ring entry ``RING_BASE + 64 * index``. Fields marked reserved must be zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [2:0]
     - ``agg``
     - 0 SUM, 1 SUM_COEF, 2 MEAN, 3 MAX, 4 MIN; 5 to 7 are illegal
   * - 0
     - [4]
     - ``fmt``
     - 0 INT8, 1 BF16
   * - 0
     - [3]
     - reserved
     -
   * - 0
     - [5]
     - ``self_loop``
     - add a self edge (v, v) to every destination
   * - 0
     - [6]
     - ``mlp_next``
     - this layer chains into the next ring entry
   * - 0
     - [7]
     - ``sampled``
     - edges come from ``sidx`` instead of colptr and rowidx
   * - 0
     - [9:8]
     - ``readout``
     - 0 none, 1 SUM, 2 MEAN, 3 MAX
   * - 0
     - [10]
     - ``act``
     - 0 none, 1 ReLU
   * - 0
     - [11]
     - ``chained``
     - set on the second descriptor of a chain, clear elsewhere
   * - 0
     - [23:16]
     - ``samples``
     - sample slots per vertex, 1..64 when ``sampled``, else 0
   * - 1
     - [23:0]
     - ``nv``
     - vertices, 1..16,777,215
   * - 1
     - [29:24]
     - ``agg_shift``
     - aggregation requantization shift, 0..47
   * - 2
     - [10:0]
     - ``flen_in``
     - input feature length, 1..1,024
   * - 2
     - [15:11]
     - ``out_shift``
     - output requantization shift, 0..31
   * - 2
     - [26:16]
     - ``flen_out``
     - output feature length, 1..1,024
   * - 3
     - [10:0]
     - ``hidden``
     - chained hidden width 1..1,024 when ``mlp_next``, else 0
   * - 3
     - [31:16]
     - ``self_weight``
     - self-edge weight under SUM: Q2.14 in INT8, BF16 in BF16
   * - 4
     - [15:0]
     - ``agg_mult``
     - aggregation requantization multiplier, unsigned
   * - 4
     - [31:16]
     - ``out_mult``
     - output requantization multiplier, unsigned
   * - 5
     - [23:0]
     - ``ro_first``
     - first vertex of the readout range
   * - 6
     - [23:0]
     - ``ro_last``
     - last vertex of the readout range
   * - 7
     - [31:0]
     - ``colptr``
     - graph offset of ``nv + 1`` uint32 column pointers
   * - 8
     - [31:0]
     - ``rowidx``
     - graph offset of uint32 source rows
   * - 9
     - [31:0]
     - ``coef``
     - graph offset of 16-bit edge coefficients (SUM_COEF), or of the uint32 ``sidx`` array (sampled)
   * - 10
     - [31:0]
     - ``selfcoef``
     - graph offset of 16-bit per-vertex self coefficients (SUM_COEF with ``self_loop``)
   * - 11
     - [31:0]
     - ``x_in``
     - feat_in offset of the input rows
   * - 12
     - [31:0]
     - ``w``
     - weights offset of the weight matrix
   * - 13
     - [31:0]
     - ``bias``
     - weights offset of the bias vector
   * - 14
     - [31:0]
     - ``x_out``
     - feat_out offset of the output rows
   * - 15
     - [31:0]
     - ``ro_ptr``
     - feat_out offset of the readout row

Unlisted bits (word 0 [3], [15:12], [31:24]; word 1 [31:30]; word 3 [15:11]; words 5 and 6 [31:24]; word 2 [31:27]) are reserved.

Memory layouts
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Array
     - Element
     - Address of element
   * - colptr
     - uint32, non-decreasing
     - ``colptr + 4 * v`` for v in 0..nv
   * - rowidx
     - uint32, ascending within a column
     - ``rowidx + 4 * e``; the in-edges of v are e in ``[colptr[v], colptr[v+1])``
   * - coef
     - Q1.15 (INT8) or BF16 (BF16)
     - ``coef + 2 * e``
   * - sidx
     - uint32, 0xFFFFFFFF marks an empty slot
     - ``coef + 4 * (samples * v + s)``
   * - selfcoef
     - Q1.15 or BF16
     - ``selfcoef + 2 * v``
   * - input rows
     - INT8 or BF16, packed
     - ``x_in + (flen_in * v + k) * esize``
   * - weights
     - INT8 or BF16, row-major by input
     - ``w + (flen_out * k + j) * esize``
   * - bias
     - INT32 or FP32
     - ``bias + 4 * j``
   * - output rows
     - INT8 or BF16, packed
     - ``x_out + (flen_out * v + j) * esize``
   * - readout row
     - INT32 or FP32
     - ``ro_ptr + 4 * j``

``esize`` is 1 for INT8 and 2 for BF16. Input and output rows are packed, so a row need not start or end on a 64-byte boundary. Output bytes outside the layer's rows are never written.

Validation
~~~~~~~~~~

When a descriptor is fetched, its static fields are checked in the order of this table. The first failing check faults the context with its code, and the fault address is the bus address of the descriptor. No work of that descriptor is dispatched.

.. list-table::
   :header-rows: 1

   * - Check
     - Code
   * - every reserved bit is zero
     - ``DESC_RSV``
   * - ``agg`` is 0..4; under ``sampled``, ``agg`` is SUM, MEAN, MAX or MIN; ``chained`` is clear on a first descriptor
     - ``DESC_CODE``
   * - ``x_in``, ``x_out``, ``w`` and ``bias`` are multiples of 128; ``colptr``, ``rowidx``, ``coef`` (``sidx``), ``ro_ptr`` are multiples of 4; ``selfcoef`` is a multiple of 2
     - ``DESC_ALIGN``
   * - ``nv`` >= 1, ``flen_in`` and ``flen_out`` in 1..1,024, ``samples`` in 1..64 when ``sampled`` and 0 otherwise, ``hidden`` in 1..1,024 when ``mlp_next`` and 0 otherwise, ``ro_first`` <= ``ro_last`` < ``nv`` when ``readout`` is set, ``agg_shift`` <= 47
     - ``DESC_RANGE``
   * - for a chain: the next ring entry is posted, has ``chained`` set, ``mlp_next`` and ``readout`` clear, the same ``nv`` and ``fmt``, ``flen_in`` equal to the first's ``hidden``, and the first has ``readout`` clear and ``flen_out`` equal to its ``hidden``
     - ``DESC_CHAIN``

The chained descriptor gets the same checks for reserved bits, codes, alignment and ranges, and a fault there reports its own bus address. The chained descriptor's ``w``, ``bias``, ``flen_out``, ``out_mult``, ``out_shift``, ``act`` and ``x_out`` apply to the second layer. The first descriptor's ``flen_out`` must equal its ``hidden``; its ``x_out`` is unused. A chain completes as one layer with one completion record.

Colptr and rowidx are checked as they stream. A colptr entry below its predecessor faults with ``COLPTR`` and the address of that entry. A row index at or above ``nv`` faults with ``ROW_RANGE``, and a row index below its predecessor in the same column faults with ``ROW_ORDER``, each with the address of that index. Under ``sampled``, only ``ROW_RANGE`` applies and empty slots are skipped. Data read before a fault may already have been used by work that completes, but no layer that saw a fault completes. A layer's arrays must not change while it runs.

Work units and scheduling
-------------------------

A layer is planned into work units of consecutive whole destination vertices. Every in-edge is one term and a self edge is one term. A work unit holds at most ``cap`` terms and at most 1,024 vertices, and never crosses a multiple of ``V_MAX`` (see `Intervals`_). The cap is ``WU_CAP`` for a layer that is not sampled and ``max(WU_CAP, samples + 1)`` for a sampled layer. Where the input row is longer than 256 bytes, ``WU_CAP`` is first lowered to ``floor(2048 / ceil(L / 256))`` (``L`` as below), so that the aggregation estimate of such a work unit stays within 2,048 cycles. The cap is lowered further for a read-limited context as given under `Read reservation`_. A vertex with more terms than the cap is a hub and is cut into pieces of ``cap - 1`` real edges each, so the self edge always fits in the piece that holds its row position. A sampled vertex therefore never becomes a hub.

Each work unit has two estimates in engine cycles, where ``L = flen_in * esize`` is the input row in bytes:

.. list-table::
   :header-rows: 1

   * - Estimate
     - INT8
     - BF16
   * - aggregation
     - ``terms * ceil(L / 256)``
     - ``terms * ceil(L / 256)``
   * - combination
     - ``ceil(vertices / 32) * ceil(flen_out / 64) * flen_in``
     - four times the INT8 value

The aggregation estimate is one cycle per term and 256 bytes of row in both formats. The engine applies up to four INT8 terms per cycle on rows already in the input buffer, but a work unit whose rows miss runs at the rate of the memory ports, so the estimate follows what such a unit sustains. A unit that runs faster is not credited the difference.

Every piece of a hub with ``self_loop`` counts one more term than its real edges, because the planner cannot tell which piece holds the self edge. The planner also limits the combination estimate. Before a vertex that starts a new group of 32 vertices, the open work unit is closed if its combination estimate would then exceed the aggregation estimate of ``cap`` terms. A work unit always takes its first group, so a layer whose single group costs more than that limit is cut into work units of 32 vertices. A read-limited context's work units also hold at most 64 vertices. The unit is closed before the vertex in each case, and a vertex is never split by these rules.

Contexts are served by weighted deficit round-robin. Each context has a signed deficit. Each round gives every backlogged context ``WEIGHT * QUANTUM`` cycles of credit. A context may dispatch a work unit while its deficit is positive, and the work unit's charge, the larger of its two estimates, is subtracted at dispatch. When a unit whose aggregation estimate was at least its combination estimate retires after more than twice its aggregation estimate, the measured aggregation cycles beyond twice the estimate are subtracted from the deficit as well. A unit with estimate ``e`` and ``m`` measured cycles is therefore charged ``e + max(0, m - 2 * e)`` in all, which grows with ``m`` without a step, and a unit that retires within twice its estimate keeps its estimate as its charge. Memory latency and the reads of other contexts routinely stretch a unit by part of its estimate, and they stretch the units of short turns more than those of long turns, whose reads overlap the aggregation of the turn's earlier units. Charging that stretch would move share from light contexts to heavy ones, so the charge follows the terms dispatched unless a unit is much slower than its estimate. Once a unit has retired, its measured cycles are therefore at most twice its charge. The measured cycles run from the engine's first term of the unit to its end. A dispatch that waits for a free aggregation-buffer half waits before the charge is taken, and the engine never waits for a half inside a unit, so time spent waiting for a half is never charged. A turn that starts while the context still has credit left adds no new credit, so a turn never starts with more than ``WEIGHT * QUANTUM`` of credit. A turn of a read-limited context that ends because its next work unit would leave fewer than ``K`` beats (see `Read reservation`_) drops the credit it has left, as a turn does at the end of its layer, so the context's next turn starts with ``WEIGHT * QUANTUM``. So does a turn of a read-limited context that closes its interval because a cut of its reserved beats is still pending while another context is eligible.

A work unit is in flight from its dispatch until its retire report. While it is in flight it owes engine time: its charge less the aggregation the engine has already done of it, counted as the aggregation estimate counts it, one cycle for every 256 bytes of row of every term applied (``ceil(L / 256)`` cycles for a whole term). A work unit whose terms have all been applied owes nothing while its retire report is on its way, unless its combination estimate set its charge, in which case it owes the difference between its two estimates until it retires.

The estimate follows a unit whose rows miss. Once ``bw_edge`` has passed every source row of a work unit to ``bw_gather``, or found it passed already by an earlier work unit of the same interval (its row pass has finished, reported on ``m_rows_*`` of ``bw_edge``, which pulses ``m_rows_valid`` with the unit's info when its last row transfer is loaded and never for a unit dropped by a kill), the unit's rows are in the input buffer or on their way, and the engine applies its terms at its rate on resident rows. That rate is about twice the estimate or more where the gather unit can pair short runs (INT8 with ``pad16(flen_in)`` of 16, 32, 64 or 128) and every destination's terms form one run because all source rows of the layer fall in one window (``nv`` at most ``H``, which is 2,048 for these rows, or 1,024 for ``flen_in`` of 113 to 127). A beat then takes up to four terms of one run or two runs of one or two terms (see `Throughput and latency`_). The aggregation part of such a unit counts half. For context ``c``, let ``F`` be the sum of the charges of its work units in flight, ``U`` the sum of ``floor(e / 2)``, ``e`` the aggregation estimate, over those of them that have finished their row pass and whose layer meets both conditions, and ``p`` the aggregation done of the unit in the engine when it belongs to ``c`` and zero otherwise. The owed time of ``c`` is ``max(0, F - U - p')``, with ``p' = ceil(p / 2)`` while ``U`` is above zero and ``p' = p`` otherwise. Row passes finish in dispatch order and before their units retire, so while ``U`` is above zero the unit in the engine is one that counts half, and a unit whose terms have all been applied owes exactly the excess of its combination estimate, as above. ``U`` is zero whenever ``c`` has no work unit in flight.

A context is skipped while it has two or more work units in flight that together owe at least ``max(WEIGHT * QUANTUM, 4096)`` cycles. A context in its turn that reaches this limit keeps the turn while no other context can be served, and otherwise ends its turn with one more work unit, which closes its interval. A context therefore never owes more than its limit plus two charges, or three charges if that is more. The limit exists because aggregation runs in dispatch order, so the engine time owed by every dispatched work unit is committed ahead of every later context. Counting what is still owed rather than the whole charge lets a context dispatch its next work units, and have their edges and rows fetched, while the engine finishes the earlier ones, and the engine time committed ahead of a newly backlogged context stays within the same limit at the stated rates. The half is not a worst case. Rows that share one bank pair of the input buffer, a run of one term followed by a run of three or more, and runs of one term on destinations of one parity (a layer without self loops whose other destinations have no edges) bring a unit down to one term per beat, its estimate, and the committed time of the units that count half is then up to twice what they count. A dispatch needs a free edge-buffer slot and, for the first unit of an interval, a free aggregation-buffer half. Row passes run in dispatch order across contexts, so the rows of a newly dispatched unit wait only for the rows of the units dispatched before it, which this limit bounds, and a unit's row pass is never charged to another context.

Read reservation
~~~~~~~~~~~~~~~~

A context with a read rate (``RD_TB`` bits 5..0 not zero) reserves read beats for each work unit at dispatch. Its read bucket has a level that rises by the rate every 16 cycles up to the depth, and falls by every read beat issued for the context on either port. The beats reserved for work units in flight, and the beats held for the next work unit of an open interval (below), are counted apart as reserved beats, and the free beats are the level less the reserved beats. The reserved beats fall with every edge or gather beat of the context that is issued.

A work unit's bound ``B`` is the number of 64-byte beats that each of its graph ranges touches (colptr entries ``first_vertex`` to ``first_vertex + vertices``, then rowidx and coef under SUM_COEF, or sidx under ``sampled``, for its edges, and selfcoef under SUM_COEF with ``self_loop`` for its vertices), plus ``P`` beats for every term, counted as for the aggregation estimate. An input row that misses is read as exactly the 64-byte beats it touches, and ``P`` is the most beats that one row can touch. Because ``x_in`` is a multiple of 128, a row of ``L`` bytes starts within its beat at a multiple of ``g``, the largest power of two that divides ``L``, up to 64, so it touches at most ``ceil((L + 64 - g) / 64)`` beats. This gives ``P = R`` when ``L`` modulo 64 is zero or a power of two and ``P = R + 1`` otherwise, with ``R = ceil(L / 64)``. For example, rows of 16 INT8 elements have ``P`` = 1, rows of 100 BF16 elements ``P`` = 4 and rows of 500 INT8 elements ``P`` = 9. A range of zero bytes counts no beats. The work unit is dispatched only when the free beats are at least ``min(B + 8, depth)``, and ``B`` beats are then reserved. The eight beats cover descriptor, colptr and weight reads that were chosen before the level showed the ones ahead of them, and they match the cap below, which keeps ``B + 8`` within the depth.

The planner cuts a read-limited layer so that every work unit fits the bucket. Its cap is ``max(2, min(WU_CAP, F))`` terms with ``F = floor((64 * depth - 1349) / (64 * P + 6))``, taken as 0 when the dividend is negative, and ``max(samples + 1, max(2, min(WU_CAP, F)))`` for a sampled layer. A work unit of a read-limited context also holds at most 64 vertices, so ``B`` stays at or below ``depth - 8`` unless the cap was raised above ``F``. A sampled vertex, or a hub piece of two terms, can still need more than the depth. Such a work unit is dispatched when the free beats equal the depth, and its reads take the level below zero.

When a work unit retires, the reserved beats are cut to the sum of ``B`` over the context's work units still in flight plus the held beats, so the beats it did not use return to the free beats. Descriptor, colptr, weight and bias reads are not reserved. They take their beats from the level when they issue, and wait while fewer than 12 beats are free. The wait sees a read three cycles after it issues. Edge and gather reads never wait for the bucket. A kill clears the context's reserved beats.

Waiting reads do not keep a read of another context out of the entries of their requester. When all 4 entries of a requester at a port hold reads that wait for their buckets and the requester offers a read of a context that does not wait, one of the waiting reads at that port is issued anyway, so that the offered read can be taken. Such a read is charged like any other and leaves its context in debt. With the port taking a request every cycle and ``AGING`` of at least 100, the offered read issues within 100 cycles. A read of another context that the requester queues behind a waiting read still waits for it.

In every span of ``T`` cycles, a read-limited context's read beats at the ports never exceed ``depth + rate * T / 16`` (``T`` a multiple of 16, within one open period of the context), with ``depth`` replaced by the largest ``B`` when a work unit exceeds the depth, and plus the beats of waiting reads issued for another context as above (at most one read per port for each read of another context that found every entry of its requester at that port waiting). A context that is closed and opened again starts with full buckets, so a span that holds the close may carry up to one more ``depth``. A work unit of a read-limited context ends its turn and closes its interval when the beats left after it, free and held together, are fewer than ``K = min(depth, floor((388 + (64 * P + 6) * cap) / 64) + 16)``, the need of the largest work unit its layer can have. Otherwise its interval stays open and ``K`` beats are held for the next work unit: a dispatch that leaves the interval open reserves ``B + K`` when no beats are held yet and ``B`` when they are. The next work unit of an open interval is dispatched from the held beats without the free-beat test, because ``K`` covers its bound, and descriptor, colptr, weight and bias reads cannot take held beats. When the interval closes, the reserved beats are cut to the sum of ``B`` over the context's work units in flight, the unit that closed it included, and the held beats return to the free beats. A turn whose next work unit cannot be reserved and that has no interval open ends without a dispatch, so the other contexts are served while its bucket refills.

There is one exception, for an interval that has no rows yet because it holds only hub pieces before the hub's last piece. While no other context is eligible, a work unit that leaves fewer than ``K`` beats in such an interval does not close it. Its held beats are released as on a close, nothing more is held, and the turn waits for its bucket with the interval open, each later work unit being dispatched by the free-beat test. Closing would give every piece an interval and a half of its own, so a context alone would have no more than two pieces in flight. Once another context is eligible, or the interval gains rows, the next work unit of the turn follows the rule above and closes the interval when it leaves fewer than ``K`` beats. A read-limited turn therefore waits for its bucket with an interval open only in this case, and after another context becomes eligible for at most the refill of one work unit's need, ``min(B + 8, depth) * 16 / rate`` cycles. The free beats of a context whose read rate is 0 are unlimited, and its work units reserve nothing.

A context whose write bucket level is below zero is skipped.

A context with a write rate (``WR_TB`` bits 5..0 not zero) or a read rate opens an interval only while neither aggregation-buffer half holds an earlier interval of its own that has rows. Its output writes, or its weight reads, are paced by its buckets and can keep its interval in a half for a long time, and the other half then stays open to the other contexts. An interval that holds only hub pieces before the hub's last piece has no rows (its last work unit's ``END_VERTEX`` equals the interval base). It is released without combination once its work units retire, so it does not count, and a rate-limited context can hold both halves only while one of them holds such an interval. Every context also waits in the same way while a half of its own holds an interval with rows that contains a work unit whose combination estimate, 4,096 cycles or more, set its charge. Because of the caps on work units, only a layer whose single group of 32 vertices has a combination estimate of 4,096 cycles or more has such units. This holds whether or not another context is open, because a context that is opened or reopened while such an interval runs must find the other half free. While another context is open, a context also waits while a half of its own holds an interval with rows whose combination estimate is above 4,096 cycles, counted as the sum over its work units whose combination estimate set their charge. Otherwise a context without either rate may hold both halves.

While a context is closed, its read and write bucket levels are held at their depths and it has no reserved beats. A context is therefore opened, and reopened after an abort or a fault, with both buckets full, whatever debt it had when it was killed.

Share error and wait bound
~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``C`` be the largest charge of one work unit (the aggregation estimate of ``cap`` terms, or the combination estimate of one group of 32 vertices if that is larger), ``W`` the sum of weights of the backlogged contexts and ``D`` = 8, the edge-buffer slots. Over any span in which context ``c`` is backlogged, the charge it dispatches differs from ``w_c / W`` of the total by at most ``w_c * Q + C`` per round, so the share error over ``T`` cycles is at most ``(W * Q + 8 * C) / T`` of the total. Between two dispatches of a backlogged context, the other contexts dispatch at most ``k * sum over j != c of (w_j * Q + C)`` charge, where ``k = ceil(C / (w_c * Q))`` is the number of rounds context ``c`` may need to bring its deficit back above zero (``k`` = 1 when ``w_c * Q >= C``). A retire correction lowers a context's deficit after the dispatch, so ``k`` grows by the corrections of context ``c`` that are collected and not yet applied when it dispatches, or that arrive before it dispatches again, divided by ``w_c * Q``. A correction is applied at the context's next turn start. A correction is the measured cycles beyond twice the estimate, so a unit of measured time ``m`` adds at most ``(m - 2 * e) / (w_c * Q)`` rounds, ``e / (w_c * Q)`` fewer than a charge of its whole measured time beyond the estimate, and none while ``m`` is at most ``2 * e``. The formulas for the share error and the wait bound in charge are unchanged. The wait bound in cycles is that charge plus ``D * C`` for the work units already in flight, with every unit taking the engine cycles of its charge. A unit that takes longer, because its rows miss on a slow or shared memory, lengthens the wait by the difference, and only the part beyond twice its estimate is charged to its context afterwards. The wait in cycles also grows by the refill that a read-limited turn, alone until then on an interval of hub pieces, may need before it can close that interval (see `Read reservation`_). A context held by its in-flight limit, waiting for its read bucket, or waiting for a half that holds its own interval, is not backlogged for this bound. The engine time owed ahead of a newly backlogged context is at most the sum over the other contexts of the most they may owe (their limit plus two charges, or three charges, see `Work units and scheduling`_), or ``D * C``, whichever is smaller. Owed time counts a unit after its row pass at half where the conditions above hold, so in engine cycles this holds at the resident rate, and with rows in one bank pair the owed part of those units takes up to twice as long. The fairness target is measured with ``QUANTUM`` small against ``T``: the test uses 40,000 cycles, ``QUANTUM`` = 64 and ``WU_CAP`` = 64, and each context's share must lie within 5% of its weight share (relative, so a weight-1 context of eight weighted 1,1,1,1,2,2,4,4 must get 5.94% to 6.56% of the edges).

For the share target a context is backlogged while it has posted work. Dispatch is not visible at the ports, where a work unit's edges first appear as the reads of its rowidx beats (sidx beats under ``sampled``).

Layers of one context run in order. The first work unit of a layer is dispatched only after the previous layer of that context has completed (every output write acknowledged), so a layer may read the previous layer's output. Layers of different contexts overlap freely.

Intervals
~~~~~~~~~

An interval is a run of consecutive work units of one context and layer whose aggregated rows fit one aggregation-buffer half, at most ``V_MAX = min(1024, floor(131072 / (pad16(flen_in) + pad16(hidden))))`` vertices. An interval closes when it is full, when the layer ends, when its context's turn ends, or, while no other context is open, with a work unit after which one more unit of the same combination estimate would take the interval past 4,096 cycles of combination. That sum counts the combination estimates of the interval's work units whose combination estimate is larger than their aggregation estimate, so an interval of such units of a context alone holds at most 4,096 cycles of combination when its units are alike, and an interval of other units is not cut by it. Interval boundaries are invisible at the ports except through timing.

The block holds at most two intervals between aggregation and output, one per aggregation-buffer half. When both belong to different contexts, they are combined and written in overlapping cycles, so the output writes of two contexts may interleave. The intervals of one context are always combined and written in order. Every output row of an interval is written before any output row of the context's next interval, also when both halves hold intervals of the same context. This holds for both formats and for an INT8 interval beside a BF16 one, and the results of an interval do not depend on whether another interval, of its own context or of another, was combined beside it.

Arithmetic
----------

Every operation below is exact to the bit. Q1.15 coefficients, Q2.14 self weights, INT8 features and weights and INT32 biases are signed two's complement; ``agg_mult`` and ``out_mult`` are unsigned. The reference model reproduces it with integer arithmetic in INT8 and with IEEE-754 binary32 in BF16.

Rounding functions
~~~~~~~~~~~~~~~~~~

``sat(x, n)`` clamps ``x`` to the signed ``n``-bit range. ``rshift_away(x, s)`` is ``x / 2^s`` rounded to the nearest integer with ties away from zero, and is ``x`` when ``s`` is 0. ``recip(n)`` is ``floor(2^32 / n)`` for ``n`` >= 1, a 33-bit value.

INT8 aggregation
~~~~~~~~~~~~~~~~

Accumulators are signed 32-bit with 15 fraction bits (Q16.15), except under MEAN. Every term updates the accumulator with saturation to 32 bits immediately.

.. list-table::
   :header-rows: 1

   * - agg
     - Real edge term (feature ``x``, INT8)
     - Self edge term
   * - SUM
     - ``x * 2^15``
     - ``x * self_weight * 2`` (Q2.14 weight)
   * - SUM_COEF
     - ``x * coef[e]`` (Q1.15)
     - ``x * selfcoef[v]`` (Q1.15)
   * - MEAN
     - ``x`` (integer accumulator, no fraction bits)
     - ``x``
   * - MAX, MIN
     - ``x * 2^15``, combined by max or min
     - ``x * 2^15``

A destination's value starts from its first term. A destination with no terms gives 0 under every reduction (+0 in BF16). MEAN keeps the count ``n`` of terms (self edge included).

The result is defined by this term-by-term saturation in the summation order below. The block may apply several terms of one destination in the same cycle, and the result is then still exactly the term-by-term value, so it does not depend on how many terms the hardware takes per cycle.

The aggregated value ``a`` (Q16.15) is then reduced to the INT8 activation ``h`` that enters the array:

* SUM, SUM_COEF, MAX, MIN: ``a`` is the accumulator.
* MEAN: ``a = rshift_away(acc * recip(n), 17)`` for ``n`` >= 1, else 0.
* ``h = sat(rshift_away(a * agg_mult, agg_shift), 8)``.

BF16 aggregation
~~~~~~~~~~~~~~~~

Products of two BF16 values are computed exactly in binary32. Sums are binary32 additions with round to nearest even. Subnormal inputs of every operation in the block are treated as zero of the same sign, and a tiny result is flushed to zero of the same sign. Tininess is detected after rounding with unbounded exponent (IEEE 754, clause 7.5). A NaN result is the canonical quiet NaN 0x7FC00000.

.. list-table::
   :header-rows: 1

   * - agg
     - Real edge term
     - Self edge term
   * - SUM
     - ``x``
     - ``x * self_weight`` (BF16)
   * - SUM_COEF
     - ``x * coef[e]`` (BF16)
     - ``x * selfcoef[v]`` (BF16)
   * - MEAN
     - ``x``
     - ``x``
   * - MAX, MIN
     - ``x``
     - ``x``

MAX and MIN: if any term is NaN the result is the canonical NaN. Otherwise they compare with -0 ordered below +0, and infinities compare as usual. MEAN multiplies the binary32 sum by ``fp32(1/n)``, the reciprocal rounded to nearest even, with one rounding. The activation ``h`` is the aggregated binary32 value rounded to BF16 with round to nearest even (NaN stays the canonical NaN, as BF16 0x7FC0).

Summation order
~~~~~~~~~~~~~~~

For each destination, terms are applied in ascending source row, with the self edge placed at row ``v`` ahead of any real edge from row ``v``. Edges from the same row (multi-edges) are applied in edge-index order. Under ``sampled``, the order is ascending source row over the non-empty slots, and a row that appears in several slots is applied once per slot. The order does not depend on work units, windows or scheduling.

Combination
~~~~~~~~~~~

``y[v][j] = sum over k = 0 .. flen_in - 1 of h[v][k] * W[k][j]``, in ascending ``k``.

* INT8: signed 8-bit by signed 8-bit products into a 32-bit accumulator, which cannot overflow at ``flen_in`` <= 1,024.
* BF16: exact binary32 products, binary32 accumulation starting from the first product.

An interval is combined only once its weights and bias (their first pass, for a matrix larger than one weight-buffer half) are loaded into a weight-buffer half, and it keeps its aggregation-buffer half until then, even when all its rows have been read. The weight and bias reads of a matrix that fits one weight-buffer half can start as soon as the interval's first work unit is dispatched, while the other aggregation-buffer half holds an interval of another context, so they may be seen at the ports before the interval's feature reads. The weight and bias reads of a context are started only while its read bucket has free beats (see Read reservation), so they do not queue for the bucket in front of the weight reads of other contexts. A context whose bucket runs dry during its weight load therefore delays only its own intervals, and the interval of another context in the other half is combined meanwhile. Note that a matrix too large for one weight-buffer half is loaded pass by pass while its interval is combined, and the later passes of an interval of a read-limited context wait for the bucket while the interval holds its half.

Post processing
~~~~~~~~~~~~~~~

* INT8: ``z = sat(y + bias[j], 32)``, ``o = sat(rshift_away(z * out_mult, out_shift), 8)``, then ReLU (``max(o, 0)``) when ``act`` is ReLU.
* BF16: ``z = y + bias[j]`` in binary32, ReLU when set (a NaN stays NaN, -0 becomes +0), then rounded to BF16 with round to nearest even.

Under ``mlp_next`` the first layer's outputs ``o`` (INT8 or BF16) are the second layer's activations ``h``, and the second layer computes its own combination and post processing with the chained descriptor's fields. The second layer does not aggregate.

Readout
~~~~~~~

When ``readout`` is set, the layer's final outputs ``o[v][j]`` for ``v`` from ``ro_first`` to ``ro_last`` are combined in ascending ``v`` into one row of ``flen_out`` 32-bit values, written at ``ro_ptr``.

* INT8: SUM is ``sat`` to 32 bits after each vertex. MEAN is ``rshift_away(sum * recip(n), 32)`` with ``n = ro_last - ro_first + 1``. MAX is the maximum. Values are INT32.
* BF16: SUM is binary32 addition in vertex order, starting from the row of ``ro_first`` and not from +0, so a range whose rows are all -0 gives -0. MEAN multiplies that sum by ``fp32(1/n)``. MAX follows the NaN and signed-zero rules of aggregation. Values are FP32.

Completion
----------

A layer is complete when every output and readout write of it has an OKAY response. The block then writes a completion record of 64 bytes to the feat_out window at ``CQ_BASE + 64 * (DONE_COUNT mod CQ_SIZE)``, and after the record's OKAY response increments ``DONE_COUNT`` and sets ``IRQ.PENDING``.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - [2:0] context, [15:8] status (0 for success), [31:16] 0x4357
   * - 1
     - [15:0] ring index of the layer's (first) descriptor
   * - 2
     - ``DONE_COUNT`` after this completion
   * - 3 to 15
     - zero

An error response to the record faults the context with ``CQ_ERR``.

Records of one context are written in completion order, one at a time. Up to four completions wait behind the record in flight, and a context whose queue holds three or more does not start its next layer until the queue drains, so its work waits and no completion is ever dropped. Other contexts are not affected.

Faults
------

The first fault raised in an open context is kept in ``FAULT`` and ``FAULT_ADDR`` until the context is reopened. A raised fault kills the context and sets ``IRQ.PENDING``. Later faults of the same context are not recorded. A fault is raised when it is found, unless it belongs to a later layer than the one the context is completing (see `Faults of a later layer`_).

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
     - Fault address
   * - 0x01
     - ``DESC_RSV``
     - reserved descriptor bit set
     - descriptor bus address
   * - 0x02
     - ``DESC_CODE``
     - illegal code or flag combination
     - descriptor bus address
   * - 0x03
     - ``DESC_ALIGN``
     - misaligned pointer
     - descriptor bus address
   * - 0x04
     - ``DESC_RANGE``
     - length, count or range out of range
     - descriptor bus address
   * - 0x05
     - ``DESC_CHAIN``
     - chained pair missing or inconsistent
     - descriptor bus address of the first
   * - 0x06
     - ``RING_TAIL``
     - doorbell tail at or beyond ``RING_SIZE``
     - the written tail
   * - 0x07
     - ``COLPTR``
     - colptr decreases
     - bus address of the entry
   * - 0x08
     - ``ROW_RANGE``
     - row index at or above ``nv``
     - bus address of the index
   * - 0x09
     - ``ROW_ORDER``
     - row index decreases within a column
     - bus address of the index
   * - 0x0A
     - ``SLICE``
     - colptr slice disagrees with the work unit
     - bus address of the entry
   * - 0x0B
     - ``WINDOW``
     - access outside its window
     - bus address of the access
   * - 0x0C
     - ``RD_ERR``
     - read response SLVERR or DECERR
     - bus address of the read
   * - 0x0D
     - ``WR_ERR``
     - write response SLVERR or DECERR
     - bus address of the burst
   * - 0x0E
     - ``ABORT``
     - ``CTRL.ABORT`` or ``QUIESCE``
     - 0
   * - 0x0F
     - ``CQ_ERR``
     - error response to a completion record
     - bus address of the record

Faults of a later layer
~~~~~~~~~~~~~~~~~~~~~~~

The block fetches, validates and plans the next layer of a context while the layer before it still runs, so a fault can be found for a layer whose earlier layers have not completed. Such a fault is held until every earlier layer of the context has completed and written its completion record, so that ``DONE_COUNT`` and the fault agree with the ring.

The layers of a context are numbered from 0 in ring order since the context was opened, and a chained pair is one layer. Layer ``n`` completes with the record whose word 2 is ``n + 1``, so it is the layer that the context is completing while ``DONE_COUNT`` is ``n``. Every fault belongs to a layer as follows.

.. list-table::
   :header-rows: 1

   * - Fault
     - Layer
   * - validation of a descriptor (``DESC_RSV`` to ``DESC_CHAIN``), and ``WINDOW`` or ``RD_ERR`` of the read of a descriptor
     - the layer that the descriptor describes (both descriptors of a chain belong to one layer)
   * - ``COLPTR``, and ``WINDOW`` or ``RD_ERR`` of a colptr read
     - the layer whose colptr array is read
   * - ``SLICE``, ``ROW_RANGE``, ``ROW_ORDER``, and ``WINDOW``, ``RD_ERR`` or ``WR_ERR`` of the rowidx, coef, sidx, selfcoef, feature row, weight or bias reads and the output and readout writes
     - the layer that the access serves, also for weights and bias read ahead of combination
   * - ``CQ_ERR``, and ``WR_ERR`` of a completion record
     - the layer of the record
   * - ``RING_TAIL``, ``ABORT``
     - none: raised at once

A fault of layer ``n`` found while ``DONE_COUNT`` is ``n`` is raised at once. A fault of layer ``n`` found while ``DONE_COUNT`` is below ``n`` is held. While a fault is held:

* the context stays open and is not killed, ``STATUS`` bits 1 and 15..8, ``FAULT`` and ``FAULT_ADDR`` read as before the fault, ``IRQ.PENDING`` is not set by it, and ``QSTATUS`` does not show the context quiesced,
* the earlier layers run on, and each completes, writes its record, increments ``DONE_COUNT`` and sets ``IRQ.PENDING`` as usual,
* no layer after layer ``n`` starts its work, although its descriptor and colptr may be read, and layer ``n`` itself never completes: no record of layer ``n`` or later is written.

When ``DONE_COUNT`` reaches ``n``, that is after the OKAY response to the record of layer ``n - 1``, the held fault is raised: within two cycles of the increment, ``FAULT`` and ``FAULT_ADDR`` take its code and address, the context is killed and ``IRQ.PENDING`` is set. The 1,500 cycles to quiesce count from the raise.

A context holds at most one fault. A fault of the same layer as the held one, or of a later layer, is dropped. A fault of an earlier layer takes its place, or is raised at once if its layer is the one being completed, and the held fault is then dropped. The fault recorded is therefore the first fault of the earliest layer that faulted, and among faults of that layer found in the same cycle the lowest code.

Any kill drops a held fault without recording it: an abort or ``QUIESCE`` records ``ABORT`` with address 0, a clear of ``CTRL.ENABLE`` records no code, and a fault raised for an earlier layer records its own. A reset drops it as well. A reopen, which needs the context quiesced, starts with no fault held, so the next use of the context never sees a fault of an earlier one.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Output writes of two contexts to the same address
     - Order is free. Windows of different contexts are expected not to overlap.
   * - Output writes of a context whose write token bucket is in debt, and output writes of another context
     - No new output burst of the context in debt is issued until its bucket leaves debt, and output bursts of other contexts go on meanwhile. The context in debt keeps its unwritten rows in at most one of the two 32 KB halves of the output buffer, except a group of 32 rows larger than a half, which waits for both halves to be empty and then takes both. When that half is full, its next rows wait, and so do later rows of other contexts whose intervals used the same aggregation-buffer half after it. Rows of the interval in the other aggregation-buffer half go on.
   * - A layer's output writes and its completion record
     - Every output write has its OKAY response before the record is issued.
   * - A layer's reads and the previous layer's writes of the same context
     - The previous layer's writes are all acknowledged before the next layer's first read of features.
   * - Output writes within one layer
     - Order is free. Each byte is written once.
   * - Output writes and completions of two contexts whose intervals are combined at once
     - Order is free between the two contexts. The writes of each context keep the order of its own intervals, and each completion follows its own layer's writes.
   * - Register write of a config register and a running context
     - The write is refused with SLVERR while the context is open.
   * - Doorbell and abort in the same context
     - A doorbell write after an abort is ignored. A doorbell accepted before the abort is dropped with the rest of the context's work.
   * - Abort and completion of the same layer
     - A record is issued when the port tracker takes it, one cycle before its ``AWVALID`` rises. A record issued before the kill is written whole, and ``DONE_COUNT`` counts it when its response arrives. A later one is not written and not counted.
   * - Two faults of one context in the same cycle
     - The fault of the earlier layer wins (see `Faults of a later layer`_). Among faults of one layer, the lowest code is recorded.
   * - A held fault of layer ``n`` and the completion of layer ``n - 1``
     - The record of layer ``n - 1`` is written and counted first, and the fault is raised after ``DONE_COUNT`` reaches ``n``. No record of layer ``n`` is written.
   * - Abort, ``QUIESCE`` or a clear of ``CTRL.ENABLE`` while a fault is held
     - The abort is recorded (no code for a clear), and the held fault is never reported.
   * - ``IRQ`` clear and a new completion in the same cycle
     - ``PENDING`` stays set.

Throughput and latency
----------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Throughput
     - Latency
   * - Memory ports
     - one read or write request and one data beat per port per cycle
     - two cycles from request to AR or AW
   * - Aggregation
     - 512 INT8 or 128 BF16 elements per cycle; a row of 128 INT8 elements or fewer retires four terms per cycle, of 256 two
     - tens of cycles from feature beat to lane
   * - Combination
     - 2,048 INT8 or 512 BF16 MACs per cycle. At the ports the rate shows as the spacing of a layer's output rows while combination is its slowest stage.
     - INT8: ``max(flen_in, 66)`` cycles per 64-wide output tile, read out from 69 cycles after its last ``k``. BF16: ``max(4 * flen_in, 66)`` cycles per tile, read out from 76 cycles after its last ``k``
   * - Abort or fault to quiesced
     - at most 1,500 cycles, plus any time the memory holds a request or response of the context (see `Contexts`_)
     -

Read-port utilization is measured at the two memory ports over a layer's aggregation cycles, which run from the first to the last read beat of its input features. It is the number of read beats of any kind in that span divided by twice the span's length in cycles.
