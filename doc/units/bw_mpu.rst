bw_mpu
======

The memory protection unit checks every request of every requester lane against one window of its context before the request reaches ``bw_marb``. It adds the bus address, the context's QoS and its StreamID, drops the requests of killed contexts, and reports window violations on its fault port. The unit is ``bw_mpu.v`` with one ``bw_mpu_lane.v`` per lane: five read lanes and two write lanes.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W`` and ``BW_NWIN`` is 4. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

Check stage
-----------

Each lane first holds an accepted request for one cycle in an input register, so the window check starts from a register and not from the requester's logic. Behind it are a select register and one registered check stage with a skid entry. The input register and the select register advance whenever the skid entry is free or they are empty, so a lane takes one request per cycle, and its ``s_*_ready`` is formed from registers only. The fields of the input register load in every cycle in which it can take a request, so a requester's ``s_*_valid`` reaches only the valid bit of the input register. In a cycle with ``s_*_ready`` low nothing loads, so a request that a requester withdraws before it is taken leaves no trace in the lane. A lane holds at most four requests. In the cycle a request leaves the input register, the lane selects the window by context and window number (write lanes always use feat_out), the context's QoS and StreamID, and the request's extent ``offset / 64 + beats``, where ``beats`` is 1 or 2 for a read and ``len + 1`` for a write burst, and registers them. In the cycle it leaves the select register, the lane computes

* the bus address, ``base * 64 + offset``, truncated to 48 bits;
* the pass bit, extent ``<= len``.

Offsets are ``BW_OFF_W`` (36) bits wide, which holds every element offset of the memory layouts in the interface specification, and the extent is kept at 33 bits. An access at or past the end of a window of up to 2^32 - 1 granules therefore faults and never wraps. Pointers, ``RING_BASE`` and ``CQ_BASE`` stay 32 bits (``BW_PTR_W``) up to the requesters, which form the offsets.

The window select and the address add did not fit one cycle together (-189 ps in the last full-size synthesis), so the select register adds one cycle to every request between a requester and ``bw_marb``.

These are stored with the request. The entry at the head of the stage then leaves in exactly one of three ways.

.. list-table::
   :header-rows: 1

   * - Head entry
     - Context killed
     - Action
   * - passes
     - no
     - shown on ``m_*`` until taken
   * - passes
     - yes, before it was shown
     - dropped, no fault
   * - passes
     - yes, after it was shown
     - stays shown until taken, because ``bw_marb`` drops it
   * - fails
     - no
     - waits for the fault port, then consumed
   * - fails
     - yes
     - dropped, no fault

A request of a killed context is never newly shown on ``m_*``. The write lanes show a request only while their data queue has room, because every burst that leaves needs a decision for its data.

Faults
------

Several lanes may hold a failing head in one cycle. A round-robin arbiter grants one per cycle, and the granted entry is consumed and reported in the next cycle on ``fault_*`` with ``WINDOW``, the context, the bus address and the lane (``fault_lane``, reads 0 to 4 and writes 5 and 6), from which ``bw_host`` tells the layer of the fault. The others keep their entries until granted, so no fault is lost. A failing entry whose context is killed while it waits is dropped without a report, which is correct because ``bw_host`` keeps only the first fault of a context.

Write data
----------

Each write lane has a four-entry decision queue. A burst that leaves the stage pushes its decision (pass or drop) and context. Data beats follow the head decision: a passed burst's beats go to ``m_wd_*`` with their handshake, a dropped burst's beats are taken and discarded, and the decision is popped on the beat with ``s_wd_last``. Beats wait while the queue is empty. The data path has no register, so ``m_wd_ready`` reaches ``s_wd_ready`` through one gate.

Idle
----

``idle[c]`` is low while any lane holds a request of context ``c`` in its input register, its select register or its stage, or a write lane owes data beats of a burst of ``c``. It is formed from registers only.

State
-----

.. list-table::
   :header-rows: 1

   * - State
     - Per
     - Content
   * - input register
     - lane
     - context, window number, offset, beats or length, tag
   * - output and skid entries
     - lane
     - pass bit, QoS, StreamID, context, bus address, tag, beats or length
   * - shown flag
     - lane
     - the head entry was shown and not taken
   * - decision queue
     - write lane
     - four entries of pass bit and context
   * - burst counts
     - write lane and context
     - bursts with data still owed
   * - fault register
     - unit
     - valid, context, bus address
   * - arbiter pointer
     - unit
     - next lane to grant

Verification
------------

The unit bench is ``dv/units/mpu`` (``make bench-unit_mpu`` with ``dv/units/mpu/bench.mk`` included). A scoreboard written from the rule above classifies every accepted request as passed, reported or dropped, and allows a drop only when the context was killed after the request was accepted.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_all_pass``
     - address, QoS, StreamID, tag and length of requests inside their windows, order per lane
   * - ``test_window_faults``
     - failing requests consumed and reported, contexts killed a cycle after their fault and reopened later
   * - ``test_faults_without_kill``
     - every failing request reported when no kill follows, with all seven lanes failing together
   * - ``test_kill_drops``
     - requests and write data of killed contexts dropped, others unaffected
   * - ``test_full_rate``
     - one request per cycle on every read lane
   * - ``test_full_rate_writes``
     - one one-beat burst and its data beat per cycle on every write lane
   * - ``test_reset_in_traffic``
     - no handshake in reset, acceptance in the first cycle after, clean traffic after a reset in mid-traffic
   * - ``test_input_stage_stall``
     - back-to-back reads held downstream for 12 cycles fill the input register and both entries behind it, ``s_rd_ready`` falls, the held requests keep their contexts busy, and one request per cycle per read lane follows the release
   * - ``test_offsets_past_4g``
     - windows of 2^26 - 2 to 2^32 - 1 granules and offsets around 4 GB, around each window's end and up to 2^36 - 1: the pass bit and bus address follow the whole offset

The bound checker ``dv/checkers/bw_mpu_checker.sv`` holds the properties as concurrent SVA: no address outside a window of its context reaches ``m_*``, QoS and StreamID belong to the context, no new request of a killed context is shown, requests are held until taken, data never precedes its burst, faults carry ``WINDOW`` and belong to live contexts, and nothing is shown or accepted in reset.

The same properties are written for SymbiYosys in ``formal/bw_mpu_lane_formal.sv`` (one lane: window, kill, hold, nothing created, at most four held, QoS and StreamID) and ``formal/bw_mpu_formal.sv`` (whole unit: fault code, live-context faults, kill, hold, data after burst, reset), run by ``formal/bw_mpu.sby`` with the tasks ``lane`` and ``unit``. Both are bounded proofs. The lane task runs to a depth of 8 cycles in ``make formal`` and the unit task to 8, with window bases and lengths below 256 granules and offsets below 64 KB, and configuration fixed over the trace. The lane task also leaves the offset bits from 32 up free, so that every offset past 4 GB must fault in these windows. Both tasks pass. The lane task passed to a depth of 10 in about 21 minutes, which is too long for CI, so ``make formal`` runs it to 8 (about 7 minutes, and 23 minutes in the run after the input register fields were made to load without the valid, on a host shared with other jobs). The unit task takes about one minute with one solver thread. As a check of the harnesses, a deliberate fault applied to a copy of the RTL (one granule too many allowed) fails the lane task at step 3, and another (data beats not held back by their decision) fails the unit task at step 2. A third, the extent formed from offset bits 31 to 6 alone, fails the lane task at step 5.

Known limits
------------

* The formal runs are bounded model checks only, at the depths and sizes given above. No induction proof was attempted.
* The window mux now has a register stage of its own before the 48-bit address add and the pass compare. Neither ``make synth`` nor ``make pnr UNIT=bw_mpu`` was run again after this change, so the layout figures of the layout guide are those of the lane before it.
* A window whose base plus length passes the top of the 48-bit bus address space wraps, and the check does not catch it. The bus address is truncated to 48 bits.
