bw_marb
=======

The memory arbiter takes the checked requests of the five read lanes and two write lanes from ``bw_mpu``, sends each to one of the two ports, and issues at most one request per port per cycle to that port's ``bw_rob``. Each port has its own queues and arbiter (``bw_marb_port``). The token buckets with the read reservations, the write data routing and the write debt flags are shared by both ports and live in ``bw_marb``.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

Port and bank
-------------

The port of a request is ``^(addr[38:7] & PORT_MASK)`` and its bank is ``{^(addr[38:7] & BANK_MASK1), ^(addr[38:7] & BANK_MASK0)}``. Both are computed when the request is accepted and kept with it, so a mask written later applies to new requests only. With the reset masks the ports interleave every 128 bytes and the four banks every 256 bytes within a port.

Registered inputs
-----------------

Every configuration input and ``ctx_kill`` is registered at the edge of the unit, because in the block they come from registers of ``bw_host`` and would otherwise start long paths into the bucket adders and the port requests. The configuration registers follow their inputs without a reset, so they hold the reset values of ``bw_host`` from the first cycle after reset. The kill and ``AGING`` are looked up per entry a cycle ahead (see `Arbitration`_), which gives the same timing as a register of the input.

.. list-table::
   :header-rows: 1

   * - Input
     - Effect of the extra cycle
   * - ``PORT_MASK``, ``BANK_MASK0``, ``BANK_MASK1``
     - a request accepted in the first cycle after the mask changes still takes the old port and bank
   * - ``AGING``
     - a new bound applies one cycle later
   * - ``cfg_rd_rate``, ``cfg_rd_depth``, ``cfg_wr_rate``, ``cfg_wr_depth``, ``cfg_open``
     - the buckets follow a new setting, an open or a close one cycle later
   * - ``ctx_kill``
     - a read of the killed context offered in the first cycle of the kill is queued and leaves its entry in the next cycle instead of being dropped at once, one more read of the context can be chosen in that cycle, and its reserved beats clear one cycle later

Queues
------

.. list-table::
   :header-rows: 1

   * - Queue
     - Per port
     - Order
   * - read entries
     - 4 per read lane, 20 in all
     - none, any entry may be chosen
   * - write queue
     - 4 bursts
     - acceptance order
   * - data order
     - 8 bursts per write lane and per port
     - acceptance order

A read lane is ready when its four entries on both ports have room, so a lane never waits on the address of its own request. A read of a killed context is accepted and dropped. One burst is accepted per cycle, from the write lane that holds the grant, and only when the write queues of both ports, the lane's data order queue and the data order queues of both ports have room. The grant is a register that moves to the other lane whenever that lane offers a burst, so two busy lanes take turns and one busy lane keeps the grant. The ready outputs therefore depend on registers only.

Each entry keeps its request, its bank, a batch bit and a 16-bit age that counts cycles since acceptance and stops at 65,535.

Arbitration
-----------

Each port chooses one request per cycle in this order:

1. A request presented in the previous cycle and not taken. It stays on the outputs until ``bw_rob`` takes it, even if its context is killed or held in the meantime.
2. A read entry whose age has reached ``AGING``, the lowest entry first, then the head of the write queue if its age has reached ``AGING``.
3. The batch, in class order: class 0 (lanes 0 to 2), class 1 (lane 3), class 2 (lane 4), and the head of the write queue (class 3). Within a class the banks are tried in the order b + 1, b + 2, b + 3 and b (modulo 4), where b is the bank of the last read issued on the port, and within a bank the lowest entry goes first.

A batch is every request of the port that is pending when the previous batch has nothing left that may go. When a cycle finds no eligible request with its batch bit set, every pending request, held ones included, gets its batch bit set at the end of that cycle, and the choice in that same cycle is made among all eligible requests, so no cycle is lost between batches. Requests accepted later wait for the next batch. A request presented to ``bw_rob`` keeps its entry and batch bit until it is taken, so the next batch forms in the cycle after ``bw_rob`` takes the last request of the current one, also while the port's AR or AW is stalled.

An ``AGING`` of 0 makes every request aged, so requests then go lowest entry first, without batches or classes.

The bank of the last read issued (``bank_last_reg``) is one register per port. It moves with every read that ``bw_rob`` takes, whatever its class, batch or age, and is not reset between batches, so the rotation continues from one batch and one class to the next.

A presented request that ``bw_rob`` does not take stops the port, because the choice is held until it is taken. ``bw_rob`` holds two reads behind its AR output (input register and AR slice) and one burst behind its AW output (AW slice). While AR is stalled, at most two more reads go to ``bw_rob`` behind the one waiting on AR and a third stays presented, and a write that comes after that third read in the order above waits until AR takes a read again. The interface specification states what this means at the ports ("Order of requests at a port").

A request is eligible when it is queued, its context is not killed (reads), and it is not a read of a held context on the ring, plan or weight lane. Edge and gather reads are never held, because their beats were reserved when their work unit was dispatched. A held request keeps its batch bit and cannot keep a batch open, because only eligible requests count. It therefore rolls into the next batch.

Each entry has three registered flags, eligible, batch member (eligible with its batch bit set) and aged (eligible with its age at ``AGING`` or more), and each port has a registered batch flag (any batch member or a write at the head of the queue with its batch bit). All four are computed from the next state of what they stand for (the entry's valid and batch bits, the kill and hold of its context, its age against the next ``AGING`` and the lane release), so the choice starts from flip-flops without a context lookup, an age compare or the batch test. The logic moved in front of the flags has the whole period there, where it had only the part that the port budget leaves before ``m_ar*``.

The choice itself reaches ``m_ar0_*``, ``m_ar1_*``, ``m_aw0_*`` and ``m_aw1_*`` without a register: the class, bank and aging pick over the registered flags selects one entry, whose fields drive the port. A register there would add a cycle to the two from a request to AR or AW that the interface specification states, and would move the places behind AR that "Order of requests at a port" names. The unit constraints therefore give the choice half of the period and ``bw_rob`` the other half, as ``syn/unit_inputs.sdc`` lists with its reason. The last layout of the unit alone met setup with that budget (below).

Held reads and other contexts
-----------------------------

Each lane has one requester that serves every context in its own order, so a held read cannot be refused at the lane without stopping the requests of other contexts behind it. Held reads are therefore accepted, and a lane whose four entries on a port are all held reads is released on that port while it offers a read of a context that is not held. The release is decided per lane and port one cycle ahead and enters the eligible flags of the lane's entries. While it holds, the held reads of that lane on that port are eligible, and it ends after one read of the lane has issued there. One held read then leaves, its entry takes the waiting read a cycle later, and the waiting read goes with the next batch.

With the tracker taking a request every cycle and ``AGING`` above the bound, the waiting read issues within 100 cycles of being offered: 1 cycle for the flag, at most two batches of 20 reads and 4 bursts before the released read leaves, 1 cycle for the entry, two more batches before the waiting read leaves and 1 cycle for its lock. ``test_held_lane_other_context`` measures at most 7 cycles (``make bench-unit_marb``).

A released read is charged to its bucket like any other read, so its level falls below the hold and the free beats reported to ``bw_cmd`` go negative. Each read of another context that finds its lane stuck lets at most one held read go on each port, and the read bound of a read-limited context grows by those reads.

Write data
----------

Bursts issue on each port in the order they were accepted, and each write lane sends its data in the order of its own bursts. The data order queues record, for each write lane, the port of each burst, and for each port, the lane of each burst. A beat passes from a lane to a port when the lane is at the head of the port's queue and the port is at the head of the lane's queue. Both orders are taken from one acceptance order, so the oldest burst that still has data to send is always at both heads and data can never deadlock. A burst's beats never interleave with another burst's on one port. ``bw_rob`` accepts a beat only after it has taken the burst.

Writes of a killed context are not dropped. Their requester may already have sent part of the data, so the bursts are issued and their data passes through. ``bw_rob`` sends the beats of output bursts with zero strobes and drops a completion record whose context is killed when it takes the record.

Token buckets
-------------

Each context has a read bucket and a write bucket with a signed 19-bit level in beats. Every 16 cycles the level rises by the rate (``RD_TB`` or ``WR_TB`` bits 5..0), up to the depth (bits 31..16). Every request issued on either port takes its beats, one or two for a read and ``len + 1`` for a burst, one cycle after it is issued. The extra cycle keeps the tracker's ready out of the bucket adders. A rate of 0 keeps the level at the depth. The level starts at 0 after reset. While a context is closed (``cfg_open`` low), both its levels are held at their depths and its reserved beats at zero, so a context opens, or reopens after an abort or a fault, with full buckets whatever it owed when it was closed.

The read bucket also counts the beats reserved by the context's work units in flight (20 bits). ``bw_cmd`` adds each work unit's bound on ``s_resv_*`` one cycle after it dispatches it, and each edge or gather beat issued for the context takes one reserved beat. On ``s_refund_*`` the reserved beats are cut to the bound of the work units still in flight. A kill, or a rate of 0, clears them. The free beats are the registered level less the registered reserved beats and any reservation arriving in the cycle. They are registered again and sent to ``bw_cmd`` as ``rd_avail``, less eight beats unless the bucket is full with nothing reserved (saturated to 20 bits signed, and the largest value for a rate of 0). The two register stages keep the refill, the level and the reserved beats out of the adders that form ``rd_avail``. A reservation still shows in ``rd_avail`` in the cycle after it arrives, while a read, a refund or a refill shows one cycle later than before.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``rd_avail[c]``
     - free read beats less 8, registered from the registered level and reserved beats and this cycle's reservation
   * - held (internal)
     - registered from the same free beats, high while they are below 12
   * - ``wr_debt[c]``
     - the write bucket's level is below zero, registered from the level of the previous cycle

A held context's ring, plan and weight reads wait. Its edge and gather reads go, and bw_marb never holds a write, so no request of a throttled context stops a queue that other contexts share. The write rate is kept upstream: ``bw_cmd`` stops dispatching a context in write debt, and ``bw_post`` issues no new output burst of it until the debt clears.

The hold threshold of 12 beats covers the reads chosen before the hold shows them: a read issued in a cycle reaches the level in the next cycle and the hold in the cycle after that, so three cycles of two-beat reads on both ports are not yet counted. ``rd_avail`` lags the reads by one more cycle, and the hold does not see a reservation in the cycle it arrives, so four cycles of such reads (16 beats) can go against a new reservation. ``bw_cmd`` asks for eight beats above each work unit's bound, and the eight beats taken off ``rd_avail`` cover the rest. The level therefore never falls below the reserved beats, and a context's read beats at the ports never exceed ``depth + rate * T / 16`` in ``T`` cycles, except after a work unit whose bound is more than ``depth - 16`` and after held reads released for another context (see above). Such a work unit is dispatched only on a full bucket, where ``rd_avail`` is not lowered.

``idle[c]`` is registered and high when no read entry and no queued burst of ``c`` is left on either port and none is accepted in the current cycle. Because the kill is registered, ``idle`` of a killed context can rise one cycle later than before, which adds one cycle to the 1,500-cycle quiesce bound.

Reset
-----

Reset empties every queue, clears the batch bits, ages, buckets and flags, and drives every ready and valid output low while ``rst_n`` is low. The first cycle after reset accepts a request on every lane.

Verification
------------

The bound checker ``dv/checkers/bw_marb_checker.sv`` checks, per port, that a read and a write are never presented together, that a presented request is held until taken, that no new choice goes to a killed context or to a held context outside the edge and gather lanes unless its lane is released, that a request outside the batch never passes an eligible batch member, class order, that writes come after all reads of their batch, that a read chosen by class order goes to the first bank of its class after the last read's bank, that an aged read is chosen first, that no burst is chosen while an aged read waits and that the registered eligible, aged and batch flags equal what they stand for, and, for the whole arbiter, the port of each request, one burst accepted per cycle, that ``wlast`` ends each burst issued on its port, and ``idle``. It also keeps its own count of every read-limited context's reserved beats from ``s_resv_*``, ``s_refund_*`` and the edge and gather reads issued, and flags a read that would take it below zero.

The unit testbench in ``dv/units/marb`` drives the lanes and two tracker models with random backpressure and checks that every accepted read reaches its port once with its fields, that bursts reach each port in acceptance order, and that every data beat reaches the port of its burst in order.

.. list-table:: Results of ``make bench-unit_marb``
   :header-rows: 1

   * - Test
     - What it shows
   * - ``test_random_traffic``
     - five read lanes and two write lanes with random tracker backpressure
   * - ``test_port_mask``
     - another ``PORT_MASK`` spreads requests by other address bits
   * - ``test_aging``
     - ``AGING`` of 40 with a saturated port
   * - ``test_read_reservation``
     - the bench reserves work units like ``bw_cmd`` for a context of rate 4 and depth 128 that reads half of each reservation, beside an unlimited context: 4.24 beats per 16 cycles over the run, depth included, at most ``depth + rate * T / 16`` beats in every span of 16 to 4,096 cycles, the unlimited context's reads wait at most 41 cycles
   * - ``test_read_hold``
     - with nothing free, ring, plan and weight reads of a context wait while its reserved edge and gather reads go
   * - ``test_held_lane_other_context``
     - a context of rate 1 with its whole depth reserved fills the ring lane with held reads, then 12 ring reads of another context are offered one at a time beside edge and gather traffic: each issues within 7 cycles (bound 100), and 12 held reads are released for them (at most 2 each allowed)
   * - ``test_kill``
     - reads of killed contexts dropped, their bursts and data drained
   * - ``test_reset_in_traffic``
     - reset in mid-traffic, quiet in reset, requests accepted in the first cycle after
   * - ``test_reopen_full_buckets``
     - a context of rate 4 and depth 64 whose read bucket is 24 beats below zero and whose write bucket is in debt is killed and closed for 8 cycles: after the reopen it has 64 free read beats and no write debt, and reads 72 beats in the next 120 cycles, within ``depth + rate * T / 16``
   * - ``test_write_debt``
     - bursts of a context of write rate 8 and depth 64 are never held, its write debt rises and clears at the rate
   * - ``test_batch_forms_in_stall``
     - with AR stalled, a feature and a weight read form a batch and the feature read is presented. A second feature read and two edge reads that arrive later leave after the weight read, as the next batch in class order
   * - ``test_bank_rotation_across_batches``
     - after a read in bank 2, the next batch of feature reads starts at bank 3, and after an edge read in bank 3 the following feature reads start at bank 0
   * - ``test_read_held_stops_writes``
     - with AR stalled and AW free, a burst chosen before a read leaves, and a burst accepted after the read stays queued for 30 cycles until AR takes the read

Not done
--------

* A held read at the head of a lane's requester is still accepted only into a free entry. When the lane's entries on a port are all held and the next request is again a held read, that request waits at the head, and any read of another context queued behind it in the same requester waits with it until its context is released. Only a read of another context that reaches the lane can release a held one.
* Released held reads put their context into debt beyond the stated read bound, by at most one read per port for each read of another context that found the lane stuck.
* No test holds a write burst for more than 65,535 cycles because bw_marb never holds a burst, so the saturation of the write age (mutant m17) is no longer reached by a test.
* Aged requests are taken lowest entry first, not oldest first, and no bound on the wait of an aged request under continuous backpressure is checked.
* The bucket counts beats when a request leaves for ``bw_rob``, not when it reaches the port.
* The layout of the unit alone (``make pnr UNIT=bw_marb``) meets setup at WC by 73.1 ps, on the path from the reservation inputs through the read hold into the batch flag of port 1. Before the registered flags it met by 41.3 ps, on the same kind of path into the hold flag of an entry. The outputs ``m_ar*`` have 112.2 ps at WC, against 53.4 ps before, by a report of the routed design made by hand outside the make targets. The choice drives ``m_ar*`` and ``m_aw*`` without a register, so in the block the path runs on into the input register of ``bw_rob`` and is timed only by ``make synth``, which was not run again.
