bw_host
=======

The host block holds the register file of the interface specification, turns register writes into doorbells, context state and configuration buses, keeps the first fault of every context, tracks quiesce, and writes completion records. It is split into five files: ``bw_host.v`` (register port, global registers, context state, the layer of each fault report), ``bw_host_config.v`` (the configuration registers of one context, their copies and read data), ``bw_host_held.v`` (the raise and hold of one context's faults), ``bw_host_fault.v`` (lowest key of several fault reports) and ``bw_host_cq.v`` (completion queue writer).

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``BW_WU_CAP_RESET`` equals ``BW_WU_CAP_MAX``, and ``BW_WU_CAP_MAX`` is at least 16 and fits in ``BW_WU_CAP_W`` bits. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

Register port
-------------

The AXI4-Lite port takes one write and one read at a time. AW and W are captured in either order. The write takes effect in the cycle after both are held, and B is raised in the next cycle. A read address is captured, the read data is registered one cycle later, and R is raised with it. Every ready and valid output is held low while ``rst_n`` is low, and the port accepts AW, W and AR in the first cycle after reset. Address bits [1:0] and the byte strobes are ignored.

Three written values are stored changed. A ``QUANTUM`` of 0 is stored as 1, since no context would ever gain credit. A read depth below 32 in ``RD_TB`` is stored as 32. Ring, plan and weight reads wait in ``bw_marb`` until 12 beats are free, which a bucket below 12 never holds, and below about 22 beats the planner can cut only work units of two terms, which then run one at a time. ``WU_CAP`` is clamped to 16..4096. Each register reads back the stored value.

A write to a configuration register of an open context returns SLVERR and changes nothing. Every other write, including writes to read-only or unlisted addresses, returns OKAY. Reads always return OKAY, and unlisted addresses read zero.

Context state
-------------

.. list-table::
   :header-rows: 1

   * - State
     - Set by
     - Cleared by
   * - ``enable`` (``cfg_open``)
     - a write of ``CTRL.ENABLE`` = 1 to a closed context that was never opened or is quiesced, while ``QUIESCE.REQ`` is clear
     - a write of ``CTRL.ENABLE`` = 0, or reset
   * - ``kill`` (``ctx_kill``)
     - the first fault of an open context, an abort, ``QUIESCE.REQ``, or closing an open context
     - reopening, or reset
   * - fault code and address
     - the first fault raised while open and no fault is recorded
     - reopening, or reset
   * - held fault
     - a fault of a later layer than the one being completed, while open and live
     - its raise, a kill, a fault raised for an earlier layer, or reset
   * - quiesced
     - ``kill`` and every unit idle for the context in this and the previous cycle
     - reopening, or any unit not idle
   * - ``IRQ.PENDING``
     - a recorded fault or an acknowledged completion record
     - a write of 1 to ``IRQ``, unless it is set in the same cycle
   * - ``RING_TAIL``
     - a doorbell write with a tail below ``RING_SIZE`` to an open, live context
     - reopening, or reset

``ctx_kill`` rises in the cycle after its cause. The parameter ``KILL_COPIES`` gives ``ctx_kill`` one 8-bit copy per consumer, each from a register of its own, and ``WIN_COPIES`` does the same for ``cfg_win_base``. The top level takes 11 copies of the kill and 3 of the window bases (``bw_mpu``, ``bw_cmd`` and ``bw_edge``), so no register drives units on both sides of the block. Both are 1 in the unit bench. Closing an open context that is not killed also raises ``ctx_kill``, so its work drains before you can reopen it. A reopen is only accepted once ``STATUS[2]`` is set. ``STATUS[2]`` and ``QSTATUS[7:0]`` are 1 for a context that is closed and was never opened since reset, and for a killed context whose units all report idle. The quiesce input includes the completion writer itself, which is busy while a record of the context is queued or being sent.

Faults
------

Each context takes eight reports in one cycle: the five fault ports (``bw_cmd``, ``bw_edge``, ``bw_mpu`` and both ``bw_rob``) and the host's own ``RING_TAIL``, ``ABORT`` and ``CQ_ERR``. ``ABORT`` is raised by a write of ``CTRL.ABORT`` to an open context, by the write that sets ``QUIESCE.REQ``, and in every cycle while ``REQ`` stays set. ``RING_TAIL`` is raised by a doorbell whose whole 32-bit written value is at or above the effective ``RING_SIZE``, and that value is the fault address.

Every report is given the layer it belongs to, modulo 8, as the interface specification numbers them.

.. list-table::
   :header-rows: 1

   * - Report
     - Layer
   * - ``bw_cmd``
     - ``cmd_fault_layer``: the layer a faulting descriptor would start, or the layer being planned for ``COLPTR``
   * - ``bw_mpu`` on the ring or plan lane, ``bw_rob`` for a read of the ring or plan requester
     - ``ring_layer`` or ``plan_layer`` of the context from ``bw_cmd``, which does not change while such a read is outstanding
   * - ``bw_mpu`` on the host write lane, ``bw_rob`` for a write of the host requester, ``CQ_ERR``, ``RING_TAIL``, ``ABORT``
     - the layer being completed, ``DONE_COUNT`` modulo 8
   * - every other report (``bw_edge``, edge, gather, combination and output traffic)
     - the count of ``done_valid`` pulses of the context since it was opened, modulo 8

The last rule holds because ``bw_cmd`` starts no work unit of a layer before the done of the layer before it, so the engines and their traffic serve only the layer after the last done. At most six layers of a context are ahead of ``DONE_COUNT`` (four queued completions, the record in flight, the running layer and the next descriptor), so three bits tell them apart.

``bw_host_held`` sorts the reports by their distance from the layer being completed. Reports at distance zero, and the held fault once ``DONE_COUNT`` reaches its layer, are raised together: the lowest code wins, the lower report on a tie, and the winner is recorded when the context is open and has no fault recorded. Every pair of reports is compared in one step, and the winner selects its code and address. Reports of later layers are compared on their distance and code together, and the winner is held if no fault is held or if it is of an earlier layer than the held one. A raise, a kill or a close drops the held fault. While a fault is held, ``cq_room`` of the context is low, so ``bw_cmd`` starts no further layer, and while it is due the completion writer does not start the context's next record, which would be the record of the faulting layer. The raise kills the context in the next cycle, and the queued record is then dropped with the context's other completions.

Completion records
------------------

A ``done_valid`` pulse of an open, live context puts its ring index into a four-entry queue of that context. A queued completion of a killed context is dropped. The writer serves contexts round-robin and keeps at most one record per context in flight. The round-robin start is held as a mask of the contexts after the last one served, so the choice is a one-hot priority select and the record fields of the chosen context leave through an AND-OR mux without an index decode. It sends the request (one beat, ``m_wr_len`` = 0, tag = context) and the data beat (all strobes, ``m_wd_last`` high) as two independent handshakes. The record goes to offset ``CQ_BASE + 64 * (DONE_COUNT mod CQ_SIZE)`` of the feat_out window, and word 2 holds ``DONE_COUNT + 1``.

An OKAY acknowledgement on ``s_wb0`` or ``s_wb1`` whose tag names a context with a record in flight increments ``DONE_COUNT``, advances the queue slot and sets ``IRQ.PENDING``. An error acknowledgement records ``CQ_ERR`` with the bus address of the record. That address is kept in a register per context, two cycles behind the queue slot: the sum of the feat_out base and ``CQ_BASE`` is registered first, because both change only while the context is closed, and the slot offset is added in the next cycle. This keeps the slot count off the path to the fault register. The address is always settled when an error can arrive, because a context has one record in flight and its slot moves only on that record's acknowledgement. A record that a port tracker took before its context was killed is written whole and counted when its acknowledgement arrives. A record of a killed context is dropped by ``bw_mpu`` before the arbiter, or by ``bw_rob`` when it takes the burst, and is then never written or acknowledged. A reopen clears the in-flight mark of such a record.

Testbench
---------

The unit bench is ``dv/units/host`` (``make bench-unit_host`` with ``dv/units/host/bench.mk`` included). It drives the register port with the cocotbext-axi AXI4-Lite master and checks against a register model written from the register map.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_reset_values``
     - reset value of every global and context register, unlisted addresses, configuration outputs
   * - ``test_first_cycle_after_reset``
     - no handshake in reset, a write and a read in the first cycle after power-on reset, after a reset with a killed context, and after a reset while a completion record waits for the lane
   * - ``test_global_registers``
     - global writes, the ``WU_CAP`` clamp, writes to read-only registers
   * - ``test_values_that_stall_clamped``
     - a ``QUANTUM`` of 0 read back and driven as 1, and ``RD_TB`` depths of 0 to 31 read back and driven as 32 with the rate unchanged
   * - ``test_config_random``
     - 400 random configuration writes and reads against the model, SLVERR while open, configuration buses
   * - ``test_doorbell``
     - ``db_valid`` pulses, ignored doorbells, ``RING_TAIL`` fault, ``RING_HEAD``
   * - ``test_fault_priority``
     - lowest code in one cycle, first fault kept, ``ctx_kill`` one cycle after the fault, no leak to other contexts
   * - ``test_fault_random``
     - three rounds of 60 cycles of random reports on all five ports against the model of the first cycle's lowest code
   * - ``test_abort_quiesce_reopen``
     - abort, drain unit by unit, reopen, ``QUIESCE`` and ``ALL_IDLE``
   * - ``test_irq_set_wins``
     - W1C, ``IRQ_EN``, and an acknowledgement in the cycle of the clear keeping ``PENDING`` set
   * - ``test_completion_records``
     - records of three contexts under backpressure, record words, slot wrap, ``DONE_COUNT``, interrupts
   * - ``test_completion_error_and_kill``
     - ``CQ_ERR`` with the record's bus address, dropped records of killed contexts, ``DONE_COUNT`` cleared by a reopen
   * - ``test_completion_error_after_advance``
     - an error acknowledgement of the second record, sent as soon as the first is acknowledged, reports the address of the second slot
   * - ``test_records_past_4g``
     - records of a queue at ``CQ_BASE`` 0xFFFFFFC0 at 4 GB and past it, and the ``CQ_ERR`` address of the last one
   * - ``test_zero_sizes``
     - ``RING_SIZE`` and ``CQ_SIZE`` of 0 read back 0 and act as 1
   * - ``test_zz_checkers_quiet``
     - no bound checker assertion failed in the tests before it
   * - ``test_held_faults``
     - a fault of layer 2 held behind the record of layer 0, a fault of the same layer dropped, one of layer 1 taking its place and raised by the record of layer 0 with no further record, an abort while a fault is held recording ``ABORT``, a reopen and a reset leaving no fault for the next use, and a fault of the layer being completed raised at once over a held one

The bound checker ``dv/checkers/bw_host_checker.sv`` holds the handshake, kill, doorbell and completion-queue properties. For held faults it asserts that a fault report either kills the context in the next cycle or leaves a fault held, that a held fault is never kept by a closed or killed context and keeps ``cq_room`` low, that a due fault kills the context in the next cycle, and that no record of the context starts while its fault is due.

Known limits
------------

* A fifth completion of one context queued behind a record in flight is lost. A context completes at most one layer per memory round trip, so the queue does not fill in operation, and the checker flags it.
* The unit layout of ``make pnr UNIT=bw_host`` meets setup and hold at both corners (see the layout guide). ``make synth UNIT=bw_host`` gives the fault code inputs half of the period, because ``bw_rob`` forms them from logic, and the fault registers then have +68 ps after the pairwise pick (-172 ps with the three-level tree).
* The copies of the kill and the window bases only shorten wires, which synthesis before layout does not see, so their effect is not measured.
