bw_rob
======

The port tracker sits between ``bw_marb`` and one AXI4 memory port. It gives each read a slot and an AXI ID, issues the read, and routes every returning beat to its requester lane with the context, tag and beat index of the read. It also issues write bursts, forwards their data, and routes each write response. Error responses become faults of the context that issued the transaction, and a killed context's transactions are drained without reaching its requesters. ``bw_gnn`` has one instance per port. The read path, the per-context counts, the faults and the idle flags are in ``bw_rob.v``, and the write path (AW and W slices, the burst and tracking queues, the routing of write responses) is in ``bw_rob_write.v``.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``NUM_IDS`` is a power of two of at most two to the power ``BW_ID_W``, and ``SLOTS_PER_ID`` is a power of two of at least 2. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

Reads
-----

Each of the 32 read IDs owns four slots, so there are 128 slots. Slot ``s`` is ``{id, ptr}``: the upper five bits are the ID and the lower two bits a position in that ID's ring. An ID's four slots are used in ring order, so the per-ID queue of slot numbers is held entirely in a write pointer, a read pointer and a count per ID. AXI returns reads of one ID in order, so the beat of ID ``i`` always belongs to slot ``{i, rd_ptr[i]}`` and no search is needed.

An accepted read first waits one cycle in an input register, so slot allocation starts from a register and not from the arbiter logic of ``bw_marb``. It is allocated from there in the next cycle unless the AR register slice is full. The ID of the next read is picked one cycle ahead and registered: the first ID with a free slot, searching from the ID after the one in use, which stays picked while no read uses it. The search uses the ID counts before the current cycle, rotated to start after the ID in use, and that ID itself comes last with the current cycle's read counted. A slot freed in the current cycle is seen one cycle later, which delays a read by one cycle only when every ID was full. Successive reads therefore spread over all IDs, and beats of different IDs can be interleaved by the memory.

``s_ar_ready`` is high when the input register is empty or its read is allocated in this cycle, the picked ID has room, and fewer than 128 slots are in use or promised to the read in the input register. It comes from registers only. The free count moves only with the allocation from the input register and the last beat of a slot, and ``s_ar_ready`` compares it with the input register's valid bit, so ``s_ar_valid`` reaches only the input register's valid bit. The fields of the input register load in every cycle in which it can take a read. A read whose context has ``ctx_kill`` high when it reaches the tracker is accepted and dropped: it takes no slot and issues no AR. A read killed while it waits in the input register still takes its slot and issues its AR, with the slot marked drop, so its beats are discarded as they return.

.. list-table:: Read state
   :header-rows: 1

   * - State
     - Size
     - Storage
     - Written
   * - ring write pointer, read pointer, count
     - 32 x (2 + 2 + 3) bits
     - flops
     - at allocation and on the last beat of a slot
   * - beat index of the ID's head slot
     - 32 x 1 bit
     - flops
     - on every beat of the ID
   * - slot valid, drop, context
     - 128 x (1 + 1 + 3) bits
     - flops
     - at allocation, on a kill, on the last beat
   * - slot table: requester, tag, address
     - 128 x 67 bits
     - ``bw_ram_1r1w``
     - once, at allocation
   * - reads outstanding per context
     - 8 x 8 bits
     - flops
     - at allocation and on the last beat
   * - free slots
     - 8 bits
     - flops
     - at allocation and on the last beat
   * - input register: read fields, valid, drop
     - 1 read
     - flops
     - at acceptance, and drop on a kill
   * - picked ID and whether it has room
     - 5 + 1 bits
     - flops
     - every cycle

AR leaves through a ``bw_skid`` register, with ``arlen`` 0 or 1, ``arsize`` 6, INCR, ``arcache`` 4'b0011, ``arprot`` 0, and ``arqos`` and ``aruser`` from the request.

Beat pipeline
~~~~~~~~~~~~~

``rready`` is high in every cycle outside reset. A beat goes through three stages:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - R handshake on the port
   * - t + 1
     - The beat is in the input register. Slot ``{rid, rd_ptr[rid]}`` and the beat index are looked up. The slot's context and drop flag are read from flops, and ``ctx_kill`` of that context is checked directly. The slot table read is started. On ``rlast`` the slot is freed at the end of this cycle: valid cleared, ``rd_ptr`` and the count of the ID updated, the context's count decremented.
   * - t + 2
     - The slot table answers. The beat is on ``m_rsp_*`` with requester, context, tag, beat index, ``m_rsp_err`` and data, unless the slot is dropped.

The slot table is written once per read, at allocation, and only read afterwards. All state that a beat changes (ring pointers, beat index, valid and drop) is held in flops and is read and written in the same cycle t + 1, so the next beat of the same ID, one cycle later, already sees the update. No bypass is needed for it. The two remaining orderings are safe by construction:

* A slot's entry is written in the cycle its read is allocated. The AR leaves one cycle later at the earliest, so the first beat reaches the lookup at least three cycles after the write.
* A slot freed at t + 1 can be allocated again at t + 2. The table read for the last beat was issued at t + 1, and the ``bw_ram_1r1w`` read happens before the write of the same address in a later cycle, so the freed entry is never overwritten before it is read.

Beats keep the order in which they arrived on the port. A beat with an ID that has no read outstanding breaks the AXI protocol. It is ignored and flagged by the bound checker.

Throughput
~~~~~~~~~~

The tracker takes one read per cycle and one beat per cycle. A slot is held from acceptance until the cycle after its last beat, that is the memory round trip plus three cycles. With two-beat reads, 128 slots cover a round trip of about 250 cycles at one beat per cycle. With one-beat reads they cover about 125 cycles at one read per cycle.

Writes
------

A burst is accepted when the AW register, the write tracker (32 entries) and the data queue (4 entries) all have room. Every burst uses AXI ID 0, so responses return in issue order and the write tracker is a FIFO of requester, context, tag and address. ``awlen`` is ``s_aw_len``. The data queue holds the context of each accepted burst, and a data beat is accepted only while its burst is at the head of that queue, so ``s_w_*`` must carry the bursts' beats in the order the bursts were accepted.

A beat of an output burst whose context has ``ctx_kill`` high leaves with ``wstrb`` zero, so a killed context's output bursts still complete on the port but write nothing from then on. Completion records (requester ``BW_WR_HOST``) are written whole or not at all. A record whose context has ``ctx_kill`` high when the tracker takes it is dropped: it issues no AW, its beat is taken and discarded, and no response reaches ``bw_host``, which therefore does not count it. A record taken before the kill keeps its strobes and is counted when its response arrives. A record taken in cycle t is on AW from cycle t + 1, so a record that was on AW before the kill reached the tracker is written and counted, and one taken later is neither. ``bready`` is high in every cycle outside reset. A response leaves on ``m_wb_*`` one cycle after the B handshake with the lane, context and tag of the burst and ``m_wb_err`` set for SLVERR and DECERR.

Faults
------

A read beat with SLVERR or DECERR that is not dropped faults its context with ``RD_ERR`` and the address of the read. Every fault also names the requester of its read or burst on ``fault_req``, from which ``bw_host`` tells the layer of the fault. A write response with SLVERR or DECERR faults its context with ``WR_ERR`` and the address of the burst, unless the context is killed. Each context has one fault register. An error sets it only when it is empty, so the first error of a context is kept and later ones are discarded until it has left. A read error wins over a write error of the same context in the same cycle. One held fault per cycle leaves on the fault port, taken in turn from the context after the last one sent, so every held fault leaves within eight cycles.

.. list-table:: Latency
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``s_ar`` handshake
     - ``m_axi_arvalid``
     - 2
   * - ``s_aw`` handshake
     - ``m_axi_awvalid``
     - 1
   * - R handshake
     - ``m_rsp_valid``
     - 2
   * - B handshake
     - ``m_wb_valid``
     - 1
   * - error beat on ``m_rsp_*``, or B handshake
     - fault held
     - 1
   * - fault held
     - ``fault_valid``
     - 1 to 8

Kills and idle
--------------

While ``ctx_kill[c]`` is high, every valid slot of ``c`` is marked drop. The mark is set in the cycle after the kill is seen and stays until the slot frees, even if the kill falls again. A beat of a dropped slot, or of a slot whose context is killed in the lookup cycle, is discarded, and the slot frees on its last beat as usual. A kill therefore retires a context's reads as fast as the memory returns them.

``idle[c]`` is high when ``c`` has no slot in use, no read in the input register, no burst between acceptance and response (a dropped record until its beat is taken) and no held fault, and no read of ``c`` is allocated a slot, no beat of ``c`` is in its lookup cycle and no error of ``c`` is on its way to the fault register in the current cycle. Most of it is registered from the state after the current cycle. The read in the input register and a burst accepted in the cycle before clear the flag after their own registers instead, so the request valids of ``bw_marb`` do not reach the idle flops (that path missed the clock by 406.2 ps in the last full-size synthesis, from the arbiter's entry flags). The flag shows a read or burst from the cycle after its acceptance, as before, so the timing of ``STATUS.QUIESCED`` does not change. A read accepted in the cycle before a kill therefore keeps ``idle[c]`` low from the first cycle of the kill.

Reset
-----

Reset clears the rings, slot valid bits, counts, write tracker, data queue and held faults. The slot table RAM is not cleared and is read only for slots written since. While ``rst_n`` is low, every ready and valid output is low, including ``rready`` and ``bready``. The first cycle after reset accepts a read and a burst. Because an AXI transaction cannot be abandoned, the memory behind the port must be reset at the same time.

Verification
------------

The unit testbench in ``dv/units/rob`` drives ``bw_rob`` directly. Its memory model returns reads of one ID in order and picks the ID of every beat at random, so two-beat reads are split by beats of other IDs. It gives each read and write a random latency, stalls every channel, and injects SLVERR and DECERR. The scoreboard predicts every routed beat, dropped beat, write beat with its strobes, write response and fault from the accepted requests and the kill history. The bound checker ``dv/checkers/bw_rob_checker.sv`` keeps its own per-ID queues and checks that every beat is routed to the requester, context, tag and beat index of its read exactly once unless its context was killed, that the slot valid bits match the ID rings, that the free count plus the slots in use make 128 and leave a slot for the read in the input register, that the ID picked ahead has room, that the per-context counts match the slots, and the reset and handshake rules.

.. list-table:: Results of ``make bench-unit_rob``
   :header-rows: 1

   * - Test
     - What it shows
   * - ``test_random_interleave``
     - random IDs, latency 4 to 60 cycles, backpressure, one- and two-beat reads and bursts
   * - ``test_error_responses``
     - the first error of each context is reported with its address
   * - ``test_fault_storm``
     - errors on half the beats: one fault held per context, none lost, each within the stated bound
   * - ``test_kills``
     - reads of a killed context dropped at the door and in flight, output bursts finished with zero strobes, records taken while killed dropped with their beats
   * - ``test_record_after_kill``
     - a record taken under a stalled AW before its context's kill, with its beat after it, leaves with its own strobes and is acknowledged, and a record offered after the kill issues no AW or response and keeps ``idle`` low until its beat is taken
   * - ``test_idle_before_kill``
     - a read accepted in the cycle before its context is killed keeps ``idle`` low until its beats return, from the protocol model's counterexample
   * - ``test_full_table``
     - a 300 to 400 cycle memory fills all 128 slots and further reads wait
   * - ``test_full_rate``
     - a fixed 170-cycle memory with two-beat reads carries 1.000 beats per cycle
   * - ``test_one_beat_rate``
     - a fixed 110-cycle memory with one-beat reads takes 1.000 reads per cycle
   * - ``test_reset_in_traffic``
     - reset with reads and bursts in flight, quiet ports in reset, a read in the first cycle after
   * - ``test_input_register_stall``
     - back-to-back reads under a stalled AR channel fill the input register and the AR slice (at most three reads accepted), then resume in order
   * - ``test_kill_in_input_register``
     - a read killed two cycles after acceptance under a stalled AR channel keeps ``idle`` low, issues its AR and has both beats dropped (by then the read has moved on to the AR slice and holds its slot)
   * - ``test_kill_waiting_in_input_register``
     - a read of a context without slots, killed while it waits in the input register behind a full AR slice, keeps ``idle`` low until both its beats are dropped, from the pipeline model's counterexample

The cases that the read tracker models in ``model/`` turned up are covered as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - a read accepted in the cycle before its context is killed
     - ``test_idle_before_kill``
   * - two reads on one ID for different requesters, the first beat must reach the first read
     - ``test_full_table`` (four reads per ID) and the checker's per-ID queues in every test
   * - a two-beat read keeps its slot until ``rlast``, and the beat index restarts after it
     - ``test_full_table`` and ``test_random_interleave`` (one- and two-beat reads mixed on each ID)
   * - no beat of a killed context is routed after the kill
     - ``test_kills`` and ``test_idle_before_kill``
   * - two-beat reads interleaved with beats of other IDs
     - ``test_random_interleave``
   * - a read waiting in the input register is not counted busy, so a killed context shows idle without a slot
     - ``test_kill_waiting_in_input_register``
   * - a read is accepted while the only free slot is kept for the read in the input register
     - ``test_full_table`` (more reads accepted than slots) and the checker's free-count check

The properties of the bound checker are also written as immediate assertions for SymbiYosys (``formal/bw_rob.sby``, run from ``formal/`` with ``sby -f bw_rob.sby``). Both tasks use 2 IDs of 2 slots and 2 tracked bursts.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Method
   * - ``table``
     - slot valid bits match the ID rings, write pointer equals read pointer plus count, per-context counts match the slots, for any memory behavior
     - proved by k-induction of depth 8
   * - ``route``
     - every beat routed once to the requester, context, tag and beat index of its read unless killed, no beat invented, AR matches the oldest accepted read, AR, AW and W held until taken, reset quiet, each W beat with its own strobes or, for an output burst after a kill, none, no AW for a dropped record, write responses routed, every fault explained by an error; the memory follows the AXI ordering rules as assumptions
     - bounded model check of 15 steps from reset
   * - ``reach``
     - within 12 steps, a slot used a second time routes the second beat of its read (step 8), a killed beat is dropped (step 6) and a read error leaves on the fault port (step 8)
     - cover

The ``idle`` check and the bound on outstanding reads were too costly for the solver and run in simulation only. A planted fault in the beat index, in the kill check of the lookup and in the ring read pointer each made the proof fail, and these were applied to copies of the RTL only.

Not done
--------

* The drop of a killed record has not been synthesized. Its decision comes from the burst's requester and context, which leave the head of the arbiter's write queue from registers, and from the kill register, so it adds one gate to the late valid of the arbiter's choice into the AW register and the write tracker.
* Writes use a single AXI ID, so the memory cannot reorder write responses. With 16-beat bursts the 32-entry write tracker covers a 500-cycle round trip, but single-beat bursts are limited to 32 in flight.
* A read of a context that is killed after acceptance still issues its AR. Only its beats are dropped.
* The slot table is wider than 4,096 bits and goes to a register-file macro through ``bw_ram_1r1w``. Only the behavioral model of the wrapper has been simulated with this unit.
* Across units, the tracker is timed only by ``make synth`` and by the unit layout of ``make pnr``, whose port budgets stand in for ``bw_marb``. ``make synth`` has not been run since ``s_ar_valid`` was taken off the free count, so the path from the choice in ``bw_marb`` into the input register is not re-measured.
