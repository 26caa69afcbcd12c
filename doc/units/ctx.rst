Context store
=============

``slp_ctx`` holds the context states of the running job and prepares those
of the next one. It has two banks of 512 seven-bit states, each in its own
``slp_ctx_bank`` wrapper (3,584 bits, below the 4,096-bit macro limit, so the
banks are built from flops). The banks have fixed roles. The active bank
serves the engine, and the idle bank is filled with the next job's initial
states or with a snapshot.

A swap does not exchange the roles. It copies the whole idle bank into the
active bank in one cycle, which keeps the bank select out of the read path.
The copy is the only work of a swap, so the result at the ports is the same
as a role exchange.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Function
   * - ``swap_i``
     - in
     - copy the idle bank into the active bank at the clock edge; the idle
       bank then counts as empty
   * - ``rd_i[3:0]``, ``rd_state_o[3:0]``
     - in, out
     - combinational reads of the active bank; ``valid`` is not used, every
       port always returns the state at ``addr``
   * - ``wr_i[1:0]``
     - in
     - writes to the active bank at the clock edge; ``wr_i[1]`` wins when
       both name one context
   * - ``init_start_i``
     - in
     - start loading the idle bank, also while a load is in progress
   * - ``init_beat_i``, ``init_valid_i``, ``init_ready_o``
     - in, out
     - 32 beats of 16 states; byte ``i`` of beat ``b`` is state ``16*b+i``,
       bit 7 of each byte is ignored, ``lo`` and ``count`` are not used
   * - ``snapshot_i``
     - in
     - copy the active bank into the idle bank
   * - ``idle_reserve_i``
     - in
     - while high, ``snapshot_i`` has no effect
   * - ``invalidate_i``
     - in
     - a snapshot in the idle bank is discarded
   * - ``idle_state_o``
     - out
     - ``IdleEmpty``, ``IdleLoading``, ``IdleTable`` or ``IdleSnapshot``

Reads and writes
----------------

A read returns the state held at the start of the cycle, so a write in the
same cycle is seen from the next cycle on. A swap overrides the writes of its
own cycle, which belong to the job that is ending. Every read port is a
512-to-1 multiplexer of the active bank. In synthesis alone, with 0.9 ns
budgets on both sides, the read path meets 3.0 ns at the slow corner.

Initial state load
------------------

``init_start_i`` puts the idle bank into ``IdleLoading``. From the next cycle
``init_ready_o`` is high in every cycle of the load except the one after a
beat is taken. The lower eight states of a beat are written in the cycle it
is taken and the upper eight in the next one, so eight states are written
per cycle. With ``init_valid_i`` held high the load
of 32 beats takes 65 cycles from ``init_start_i`` to ``IdleTable``.
``idle_state_o`` changes two cycles after the 32nd beat is taken. The beat
with ``last`` set must be the 32nd.

A beat with ``err`` set is written like any other, but the load then ends in
``IdleEmpty`` instead of ``IdleTable``. ``init_ready_o`` is low outside a
load and in the cycle of ``init_start_i``.

Idle bank state
---------------

The events below are listed by priority. An event lower in the table has no
effect in a cycle where a higher one applies.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Next ``idle_state_o``
   * - ``swap_i``
     - ``IdleLoading`` if ``init_start_i`` is high in the same cycle,
       otherwise ``IdleEmpty``
   * - ``init_start_i``
     - ``IdleLoading``
   * - load in progress
     - ``IdleTable`` (or ``IdleEmpty`` after an error beat) when the last
       half beat is written, ``IdleLoading`` until then
   * - ``invalidate_i``
     - ``IdleEmpty`` from ``IdleSnapshot``, otherwise unchanged
   * - ``snapshot_i`` with ``idle_reserve_i`` low
     - ``IdleSnapshot``

A snapshot copies the active bank as it is after the writes of the same
cycle, so the idle bank holds every state written up to and including that
cycle. It replaces a table that the idle bank may hold. A snapshot request
during a load, with ``idle_reserve_i`` high, with ``invalidate_i`` high or in
the cycle of a swap or of ``init_start_i`` is ignored.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``no_swap_while_loading``
     - ``swap_i`` never falls in ``IdleLoading``
   * - ``init_beat_needs_start``
     - ``init_valid_i`` is high only in a load or in the cycle of
       ``init_start_i``
   * - ``init_last_on_final_beat``
     - ``last`` is set on the 32nd beat and on no other
   * - ``init_beat_hold``, ``init_beat_stable``
     - a beat offered stays, unchanged, until it is taken
   * - ``no_group_write_with_load`` (bank)
     - a bank never takes a whole-bank copy and an init write together

Verification
------------

``dv/unit/ctx/tb_ctx.sv`` runs the store against a behavioral two-bank model
written in the testbench. Every cycle it reads four random addresses, writes
two (half of them drawn from eight addresses, so writes collide and reads hit
fresh writes), and raises swaps, loads, snapshots, reserve and invalidation
at random, with random gaps in the init beats and an error beat in about one
load in ten. It compares ``idle_state_o`` and every read with the model,
reads the whole bank at intervals, times a load with ``init_valid_i`` held,
and resets the store in mid-traffic with a load started in the first cycle
after the reset. It runs 40,000 cycles on a fixed seed in Verilator
(``--binary --assert --timing``) and in the simulator.
