bw_marb
=======

The memory arbiter takes the checked requests of the five read lanes and two write lanes from ``bw_mpu``, sends each to one of the two ports, and issues at most one request per port per cycle to that port's ``bw_rob``. Each port has its own queues and arbiter (``bw_marb_port``). The token buckets with the read reservations, the write data routing and the write debt flags are shared by both ports and live in ``bw_marb``.

Port and bank
-------------

The port of a request is ``^(addr[38:7] & PORT_MASK)`` and its bank is ``{^(addr[38:7] & BANK_MASK1), ^(addr[38:7] & BANK_MASK0)}``. Both are computed when the request is accepted and kept with it, so a mask written later applies to new requests only. With the reset masks the ports interleave every 128 bytes and the four banks every 256 bytes within a port.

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

A read lane is ready when its four entries on both ports have room, so a lane never waits on the address of its own request. A read of a context with ``ctx_kill`` high is accepted and dropped. One burst is accepted per cycle. When both write lanes offer a burst they take turns, and a burst is accepted only when its port's write queue and both data order queues have room.

Each entry keeps its request, its bank, a batch bit and a 16-bit age that counts cycles since acceptance and stops at 65,535.

Arbitration
-----------

Each port chooses one request per cycle in this order:

1. A request presented in the previous cycle and not taken. It stays on the outputs until ``bw_rob`` takes it, even if its context is killed or held in the meantime.
2. A read entry whose age has reached ``AGING``, the lowest entry first, then the head of the write queue if its age has reached ``AGING``.
3. The batch, in class order: class 0 (lanes 0 to 2), class 1 (lane 3), class 2 (lane 4), and the head of the write queue (class 3). Within a class the bank after the last one issued on the port is preferred, then the next, so consecutive reads rotate over the banks. Within a bank the lowest entry goes first.

A batch is every request of the port that is pending when the previous batch has nothing left that may go. When a cycle finds no eligible request with its batch bit set, every pending request, held ones included, gets its batch bit set at the end of that cycle, and the choice in that same cycle is made among all eligible requests, so no cycle is lost between batches. Requests accepted later wait for the next batch.

An ``AGING`` of 0 makes every request aged, so requests then go lowest entry first, without batches or classes.

A request is eligible when it is queued, its context is not killed (reads), and it is not a read of a held context on the ring, plan or weight lane. Edge and gather reads are never held, because their beats were reserved when their work unit was dispatched. A held request keeps its batch bit and cannot keep a batch open, because only eligible requests count. It therefore rolls into the next batch.

Write data
----------

Bursts issue on each port in the order they were accepted, and each write lane sends its data in the order of its own bursts. The data order queues record, for each write lane, the port of each burst, and for each port, the lane of each burst. A beat passes from a lane to a port when the lane is at the head of the port's queue and the port is at the head of the lane's queue. Both orders are taken from one acceptance order, so the oldest burst that still has data to send is always at both heads and data can never deadlock. A burst's beats never interleave with another burst's on one port. ``bw_rob`` accepts a beat only after it has taken the burst.

Writes of a killed context are not dropped. Their requester may already have sent part of the data, so the bursts are issued and their data passes through. ``bw_rob`` sends those beats with zero strobes.

Token buckets
-------------

Each context has a read bucket and a write bucket with a signed 19-bit level in beats. Every 16 cycles the level rises by the rate (``RD_TB`` or ``WR_TB`` bits 5..0), up to the depth (bits 31..16). Every request issued on either port takes its beats, one or two for a read and ``len + 1`` for a burst, one cycle after it is issued. The extra cycle keeps the tracker's ready out of the bucket adders. A rate of 0 keeps the level at the depth. The level starts at 0 after reset. While a context is closed (``cfg_open`` low), both its levels are held at their depths and its reserved beats at zero, so a context opens, or reopens after an abort or a fault, with full buckets whatever it owed when it was closed.

The read bucket also counts the beats reserved by the context's work units in flight (20 bits). ``bw_cmd`` adds each work unit's bound on ``s_resv_*`` one cycle after it dispatches it, and each edge or gather beat issued for the context takes one reserved beat. On ``s_refund_*`` the reserved beats are cut to the bound of the work units still in flight. A kill, or a rate of 0, clears them. The free beats are the level less the reserved beats. They are registered and sent to ``bw_cmd`` as ``rd_avail``, less four beats unless the bucket is full with nothing reserved (saturated to 20 bits signed, and the largest value for a rate of 0).

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``rd_avail[c]``
     - free read beats less 4, registered from this cycle's level, reservations and refunds
   * - held (internal)
     - registered, high while the free beats of the previous cycle are below 8
   * - ``wr_debt[c]``
     - the write bucket's level is below zero, registered from the level of the previous cycle

A held context's ring, plan and weight reads wait. Its edge and gather reads go, and a context's writes are never held, so no request of a throttled context stops a queue that other contexts share. ``bw_cmd`` stops dispatching a context in write debt, so the write rate is kept between work units.

The eight beats of slack cover the reads chosen before the free beats show them: a read issued in a cycle reaches the free beats two cycles later, so up to two cycles of two-beat reads on both ports are not yet counted. ``bw_cmd`` asks for the same eight beats above each work unit's bound. The hold comes from a register, so it does not see a reservation in the cycle it arrives, and one more cycle of two-beat reads on both ports can go against it. The four beats taken off ``rd_avail`` cover those reads, because ``bw_cmd`` dispatches only when ``rd_avail`` holds the bound and the slack. The level therefore never falls below the reserved beats, and a context's read beats at the ports never exceed ``depth + rate * T / 16`` in ``T`` cycles, except after a work unit whose bound is more than ``depth - 12``. Such a work unit is dispatched only on a full bucket, where ``rd_avail`` is not lowered.

``idle[c]`` is registered and high when no read entry and no queued burst of ``c`` is left on either port and none is accepted in the current cycle.

Reset
-----

Reset empties every queue, clears the batch bits, ages, buckets and flags, and drives every ready and valid output low while ``rst_n`` is low. The first cycle after reset accepts a request on every lane.

Verification
------------

The bound checker ``dv/checkers/bw_marb_checker.sv`` checks, per port, that a read and a write are never presented together, that a presented request is held until taken, that no new choice goes to a killed context or to a held context outside the edge and gather lanes, that a request outside the batch never passes an eligible batch member, class order, that writes come after all reads of their batch, that an aged read is chosen first, and, for the whole arbiter, the port of each request, one burst accepted per cycle, that ``wlast`` ends each burst issued on its port, and ``idle``. It also keeps its own count of every read-limited context's reserved beats from ``s_resv_*``, ``s_refund_*`` and the edge and gather reads issued, and flags a read that would take it below zero.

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
     - the bench reserves work units like ``bw_cmd`` for a context of rate 4 and depth 128 that reads half of each reservation, beside an unlimited context: 3.93 beats per 16 cycles, reservations 1.3 times above what the rate allows without refunds, at most ``depth + rate * T / 16`` beats in every span of 16 to 4,096 cycles, the unlimited context's reads wait at most 38 cycles
   * - ``test_read_hold``
     - with nothing free, ring, plan and weight reads of a context wait while its reserved edge and gather reads go
   * - ``test_kill``
     - reads of killed contexts dropped, their bursts and data drained
   * - ``test_reset_in_traffic``
     - reset in mid-traffic, quiet in reset, requests accepted in the first cycle after
   * - ``test_reopen_full_buckets``
     - a context of rate 4 and depth 64 whose read bucket is 24 beats below zero and whose write bucket is in debt is killed and closed for 8 cycles: after the reopen it has 64 free read beats and no write debt, and reads 83 beats in the next 120 cycles, within ``depth + rate * T / 16``
   * - ``test_write_debt``
     - bursts of a context of write rate 8 and depth 64 are never held, its write debt rises and clears at the rate

Not done
--------

* Held reads of a throttled context occupy entries of the ring, plan and weight lanes. Four held reads of one lane on one port, for example ring reads of four throttled contexts, stop that lane for every context until the buckets refill.
* The write rate is kept only between work units, so a work unit's writes may run the write level far below zero.
* No test holds a write burst for more than 65,535 cycles now that bursts are never held, so the saturation of the write age (mutant m17) is no longer reached by a test.
* Aged requests are taken lowest entry first, not oldest first, and no bound on the wait of an aged request under continuous backpressure is checked.
* The bucket counts beats when a request leaves for ``bw_rob``, not when it reaches the port.
* Timing was estimated only by a synthesis run outside the make targets at the slow corner, register to register with the ports unconstrained. The choice drives ``m_ar*`` and ``m_aw*`` without a register, so the path into the allocation in ``bw_rob`` crosses both units and was not timed.
