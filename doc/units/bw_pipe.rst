bw_pipe
=======

The hand-off buffer holds the two 512 KB halves of the aggregation buffer. ``bw_agg`` fills one half for the interval it is aggregating while ``bw_comb`` reads the other, so the two engines can serve different contexts at once. Every half carries an owner (context and layer sequence) and a state, and every access is checked against them.

The unit elaborates only where ``BW_NCTX`` is two to the power ``BW_CTX_W``, ``BW_LANES`` is a multiple of 32, ``BW_PIPE_ELEMS`` is a multiple of 16, ``BW_TILE_OUT`` is a power of two of at least 16, ``BW_PIPE_ELEMS`` times two to the power ``BW_PIPE_GROUP_W`` is two to the power ``BW_VOFF_W`` (1,024), and ``BW_PIPE_HALF_GRANULES`` is a power of two. Other sizes stop elaboration at a missing module named for the rule (``bw_size_rule_*``).

Storage
-------

A half holds 131,072 elements of 32 bits as 8,192 granules of 16 elements. Granule ``g`` is placed in bank ``g mod 16`` at word ``g / 16``, so any 16 consecutive granules touch each of the 16 banks once. Each bank of each half is one ``bw_ram_1r1w`` of 512 words of 512 bits. The write port serves ``bw_agg`` row writes, and the read port serves either ``bw_agg`` partial reads or ``bw_comb`` row reads, because one half is never aggregating and combining at once. ``bw_comb`` has two row-read lanes, one per side of its array, and side ``h`` reads only half ``h``, so in split mode both halves are read in the same cycle, each through its own read port.

Row ``v - IV_BASE`` of an interval starts at granule ``(v - IV_BASE) * pad16(flen_in) / 16``. The row length is taken from the info on ``s_ivopen`` and kept per half. An access address wraps inside the half, which matters only for a partial read that runs past the last row and whose extra elements are unused.

A chained layer (``mlp_next`` in ``DESC``) also keeps one hidden row per vertex in the half. Hidden rows are placed from the top of the half downward: hidden row ``r`` starts at granule ``8192 - (r + 1) * pad16(hidden) / 16``, with ``hidden`` taken from ``DESC`` on ``s_ivopen``. Because an interval holds at most ``V_MAX`` vertices and ``V_MAX * (pad16(flen_in) + pad16(hidden))`` is at most 131,072 elements, the aggregated rows (from granule 0 upward) and the hidden rows never overlap.

Per half there are also:

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Use
   * - touched bits
     - 1,024 flops
     - set by any row write and cleared in one cycle when the interval opens, so an untouched row reads as zero data with count 0
   * - hidden touched bits
     - 1,024 flops
     - the same for hidden rows, set by hidden writes only
   * - term counts
     - 2 x 512 x 24-bit RAM, banked by the lowest bit of the vertex
     - written by a row write with ``s_pw_final`` (and by its pair row with ``s_pw_pair_final``), read with every ``s_cr`` group
   * - owner and state
     - registers
     - context, layer sequence, row length, closing info, state

Half states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Next
   * - free
     - ``s_ivopen`` on this half
     - aggregating, owner from the info, touched bits cleared
   * - aggregating
     - ``s_wudone`` for this half with ``IV_CLOSE``, owner and layer sequence matching
     - ready, closing info kept
   * - ready
     - ``m_iv`` transfer, this half being the older open one
     - combining
   * - combining
     - ``s_release`` of this half
     - free
   * - aggregating or ready
     - ``ctx_kill`` of the owner, without an ``m_iv`` transfer of this half
     - free
   * - ready
     - ``m_iv`` transfer of this half in a cycle with ``ctx_kill`` of the owner
     - combining
   * - combining
     - ``ctx_kill`` of the owner
     - stays combining until ``s_release``

``half_free[h]`` is high exactly while half ``h`` is free. An ``s_ivopen`` to a half that is not free, or for a killed context, is ignored.

A combining half of a killed context is freed only by ``s_release``. ``bw_comb`` may still have row reads in flight for it, and freeing it at once would let ``bw_cmd`` reopen the half for another tenant while those reads return. ``bw_comb`` releases every half it took, killed or not, after the answers to its accepted reads have arrived, and it never releases a half it did not take. A ready half that is being offered on ``m_iv`` when its owner is killed is withdrawn, so ``m_iv_valid`` can fall without a transfer in the cycle after the kill. The offer still stands in the cycle the kill rises, and if ``bw_comb`` takes it then, the transfer wins over the kill: the half becomes combining and is freed by the release that ``bw_comb`` sends for it. Freeing it at once would turn that later release into a release of a free half, or of a half that another context has opened meanwhile. A release that meets the owner's kill in one cycle frees the combining half, as it would without the kill.

Hand-off order
--------------

Halves go to ``bw_comb`` in the order their intervals opened. When both halves are aggregating or ready, the half opened first is the only one offered, so a younger ready half waits for an older one that is still aggregating. ``m_iv_info`` is the info of the work unit that closed the interval, so ``END_VERTEX`` ends it.

Access pipelines
----------------

``s_pw_ready``, ``s_pr_ready``, ``s_cr_ready`` and ``s_hw_ready`` are high outside reset. Every access computes its start granule from a 10 x 7-bit product of the row offset and the half's granules per row. Writes and partial reads do this in the cycle they are accepted, with one product for each half, and the access's half picks one of them, so the half does not steer the product. A row read is first registered as it arrives and computes its granule one cycle later, because ``bw_comb`` drives its two lanes from far across the block and the product does not fit behind that wire at 425 MHz. Every cycle count of a row read in the table below is therefore one higher than that of a partial read.

.. list-table::
   :header-rows: 1

   * - Access
     - Cycle after acceptance
     - Work
   * - row write
     - 1
     - owner check, rotate the 16 granules to their banks, write the masked granules, set the touched bit, write the count if final
   * - hidden write
     - 1
     - owner check, rotate the four granules to their banks, write the masked granules, set the hidden touched bit
   * - row read
     - 1
     - register the request
   * - partial read, row read
     - 1, 2
     - owner check, read the banks and the count, sample the touched bit
   * - partial read, row read
     - 2, 3
     - rotate the granules back to access order, zero an untouched row, a refused access and every granule past ``pad16(flen_in)``
   * - partial read, row read
     - 3, 4
     - answer on ``m_pr_*`` or on the ``m_cr_*`` lane of the request

A row read answers with the block it names on ``m_cr_data`` and the next block of the same row on ``m_cr_data_upper``, from the same bank read, so that ``bw_comb`` can take two blocks of an INT8 row per cycle. Twice ``BW_PIPE_ELEMS`` must not exceed ``BW_LANES``, or elaboration stops at ``bw_size_rule_two_blocks_fit_banks``. A row read with ``s_cr_hidden`` high reads a hidden row instead, with the hidden row length for the zeroing below and count 0. Granules past the padded row are zeroed because they belong to the next row, which may be untouched and still hold an earlier tenant's data. Within a touched row, ``bw_agg`` writes every granule of the padded row with the row's first write, so no element of an earlier tenant can be read. The term count of a touched row is defined once its final write has arrived.

Pair accesses
-------------

A row write with ``s_pw_pair`` high carries a second row, of vertex ``s_pw_pair_vertex``, in lanes 128 to 255, and a partial read with ``s_pr_pair`` high returns the row of ``s_pr_pair_vertex`` in elements 128 to 255. ``bw_agg`` sends them only for rows of 1, 2, 4 or 8 granules and for two vertices that differ in the lowest bit, so the two rows always lie in disjoint banks and in different count banks. The second row is addressed as an access that starts eight granules before the row, so its granules ``8 + g`` take the same bank rotation as a single access. Each bank then takes its address and data from the row that covers it. Mask bits 0 to 7 belong to the first row and bits 8 to 15 to the second. Both rows set their touched bits, and an untouched second row reads as zero on its own. Both rows share the owner check, because they belong to one work unit.

A partial read accepted in a later cycle than a row write to the same row returns the written data, and a read accepted in the same cycle returns the old data. ``bw_agg`` never sends a partial read while a write of that row is pending, so it relies on the first rule only.

Ownership checks
----------------

A row write lands only if its half is aggregating, owned by the write's context, and the context is not killed. The check is made again in the cycle of the RAM write, so a write of a killed context can never land in a half that has been reopened meanwhile. Writes of a killed context are accepted and discarded. A hidden write (``s_hw_*``, from ``bw_post``) lands only if its half is combining, owned by the write's context, and the context is not killed, and it is checked again in the cycle of the RAM write. Because a half is never aggregating and combining at once, a row write and a hidden write never use the write port of one half in the same cycle. The address and data of the write port are therefore chosen by the half state alone (hidden row while combining, second row of a pair while aggregating), and the owner and kill checks reach only the write enables, because ``ctx_kill`` arrives late in the cycle. A partial read that fails the same check as a row write, and a row read of a half that is not combining, are answered with zeros and count 0. A row read that meets a partial read on the same half in the same cycle also answers zeros, and so does a read on lane 1 that meets a read on lane 0 of the same half. Neither happens in normal operation, because a half is read by one side only and never while it aggregates. Every accepted read is answered exactly once, in order, because both engines count their answers.

``idle[c]`` is registered and is high while no half is owned by ``c`` in any state other than free and no access of ``c`` is in the pipelines.

Reduced size
------------

The banks, the granules of an access and the half follow the size section of ``rtl/bw_defs.vh``, and the reduced build of ``syn/bw_size_reduced.vh`` keeps every pipeline, state and RAM wrapper with fewer and shallower banks. The figures elsewhere on this page are those of the full size.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
     - Full size
     - Reduced build
   * - banks per half, granules of a row write or partial read (``s_pw_mask``)
     - ``BW_LANES / 16``
     - 16
     - 4
   * - granules per half
     - ``BW_PIPE_HALF_GRANULES``
     - 8,192
     - 512
   * - words per bank
     - granules per half / banks
     - 512
     - 128
   * - elements of a row read (``m_cr_data`` and ``m_cr_data_upper`` each, per lane)
     - ``BW_PIPE_ELEMS``
     - 32
     - 16
   * - row-read group index (``s_cr_group`` per lane)
     - ``BW_PIPE_GROUP_W`` bits, up to 1,024 elements a row
     - 5
     - 6
   * - granules of a hidden write (``s_hw_mask``)
     - ``BW_TILE_OUT / 16``
     - 4
     - 2

The second row of a pair takes the upper half of the banks, so its access starts ``BW_LANES / 32`` granules before the row. A reduced half holds 8,192 elements. ``bw_cmd`` sizes its intervals from the same macro, so ``V_MAX * (pad16(flen_in) + pad16(hidden))`` stays within the half at either size. ``make pnr UNIT=bw_pipe`` lays out the reduced build, and the layout guide gives its figures.

Not built
---------

* The unit benches ``pipe`` and ``pipe_refusal`` drive no pair accesses. Pair writes and reads are run only through ``bw_agg`` in bench ``agg`` and at the top level.
* The unit benches ``pipe`` and ``pipe_refusal`` drive row reads on lane 0 only. Lane 1 is exercised through ``bw_comb`` at the top level, not by a unit test.
* Every granule of ``pad16(hidden)`` of a hidden row must be written by ``bw_post``. A hidden row that is written only in part shows the earlier contents of the other granules, which may be another tenant's data.
* Timing has not been measured by a make target. A synthesis of ``bw_pipe`` alone at the ASAP7 slow corner, run by hand outside the make targets with the unit port budgets and the bank RAMs as macros, fails on 13 endpoints, all granule products of accesses accepted from a port (the worst a partial read at -265 ps). The known issues give the figures before and after the row-read register and the pair accesses.

Verification
------------

``dv/units/pipe`` drives ``bw_pipe`` alone against a reference of the half contents, and ``dv/units/agg`` reaches it through ``bw_agg``. You run both with ``make test``.

.. list-table::
   :header-rows: 1

   * - Bench
     - Test
     - Case
   * - ``pipe``
     - ``test_rows_random``
     - masked writes and partial reads at random rows and chunks of three row lengths, then every group through ``s_cr``
   * - ``pipe``
     - ``test_write_read_order``
     - a partial read in the cycle of a write and one cycle later
   * - ``pipe``
     - ``test_handoff_order``
     - a younger ready half waits for the older one
   * - ``pipe``
     - ``test_kill_states``
     - kill of an aggregating and a combining half, reads answered until release
   * - ``pipe``
     - ``test_kill_meets_take``
     - an offer taken in the cycle of its owner's kill stays held, its rows are still answered and it is freed by its release; an offer still waiting at the kill is withdrawn and its half freed at once
   * - ``pipe``
     - ``test_reset_in_use``
     - reset with rows written, then an interval opened in the first cycle after reset whose new owner reads only zeros
   * - ``pipe``
     - ``test_hidden_rows``
     - 500-element rows and 128-element hidden rows filling a half (204 vertices): both read back intact, an unwritten hidden row reads as zero, and a hidden write of another context is dropped
   * - ``pipe_refusal``
     - ``test_foreign_accesses``
     - writes and reads by a context that does not own the half, a write to a free half, a row read of an aggregating half
   * - ``pipe_refusal``
     - ``test_reopen_after_kill``
     - a write offered after the kill is dropped and the next owner sees none of the old rows

The refusal bench runs without the checker, because every access in it is one the checker reports.

Checker
-------

``dv/checkers/bw_pipe_checker.sv`` is bound to every instance. It keeps its own copy of the half states from the ports and asserts that every ``s_ivopen``, row write, partial read, work-unit completion, row read and release finds its half in the right state and, where the access carries one, with the right owner. It also asserts that halves are offered in open order, that the two row-read lanes never read one half in the same cycle, that ``half_free`` agrees with the states, that every answer has a request, and that ``idle`` is low while a half is owned.
