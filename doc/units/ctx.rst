Context store
=============

``slp_ctx`` holds the context states of the running job and prepares those
of the next one. It has two banks of 512 seven-bit states, each in its own
``slp_ctx_bank`` wrapper (3,584 bits, below the 4,096-bit macro limit, so the
banks are built from flops). The banks have fixed roles. The active bank
serves the engine and is copied out to the snapshot write stream, and the
idle bank is filled with the next job's initial states, from the table image
or from a saved set.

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
   * - ``idle_state_o``
     - out
     - ``IdleEmpty``, ``IdleLoading`` or ``IdleTable``
   * - ``snap_valid_i``, ``snap_ready_o``
     - in, out
     - copy request from the syntax port; taken when both are high
   * - ``snap_busy_o``
     - out
     - a copy is running
   * - ``snap_room_i``
     - in
     - the snapshot write stream can take a whole set and its command
   * - ``snap_beat_o``, ``snap_beat_valid_o``, ``snap_beat_ready_i``
     - out, out, in
     - the 32 beats of the set, ``last`` on the final one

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

A saved set is loaded the same way, because it has the layout of an
initial-state block. ``IdleTable`` means that the idle bank holds a complete
set, whatever its source.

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

Copy-out
--------

``snap_ready_o`` is high while ``snap_room_i`` is high and no copy runs. In
the cycle after the request is taken, ``snap_busy_o`` and
``snap_beat_valid_o`` rise and the store presents the active bank row by row,
16 states a beat, as byte ``{0, state}`` of context ``16*b+i`` in lane ``i``
of beat ``b``. One beat moves in each cycle in which the stream is ready, and
``snap_busy_o`` falls after the beat with ``last``. With the stream ready, a
copy is busy for exactly 32 cycles (``make unit-ctx``, which also times it),
and the next copy can be taken in the cycle after the last beat.

At the top level, a snapshot that finds the stream free and the port quiet
holds the syntax port for 36 cycles in both variants, from the cycle after
its acceptance to its response (test ``saved_wpp_dep``, seed 1). Of these,
33 are the copy with its handshake cycle. When earlier bins are still in the
encoder's engine, the request waits for them, and the same test sees up to
39 cycles from the previous response.

The beats are read from the bank flops, so the set holds every write made up
to and including the cycle of the handshake. The syntax port carries out no
later request while ``snap_busy_o`` is high, so nothing writes the active
bank and no job swaps it during a copy. ``slp_core`` keeps the engine busy
for the next job's start until the copy ends. A copy that has started always
completes, also across an abort, because the stream holds the set's command
from the handshake. Loading the idle bank goes on during a copy.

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
   * - ``no_swap_while_copying``, ``no_write_while_copying``
     - neither a swap nor a write reaches the active bank during a copy
   * - ``snap_beats_back_to_back``
     - the stream takes every copy beat in the cycle it is offered
   * - ``no_group_write_with_load`` (bank)
     - a bank never takes a whole-bank copy and an init write together

Verification
------------

``dv/unit/ctx/tb_ctx.sv`` runs the store against a behavioral two-bank model
written in the testbench. Every cycle it reads four random addresses, writes
two (half of them drawn from eight addresses, so writes collide and reads hit
fresh writes), and raises swaps and loads at random, with random gaps in the
init beats and an error beat in about one load in ten. Copy requests come at
random and are held until taken or, now and then, withdrawn, with
``snap_room_i`` low in a quarter of the cycles, and the test writes nothing
and swaps nothing while a copy runs, as the port does. It compares
``idle_state_o``, every read, ``snap_ready_o``, ``snap_busy_o`` and every
copy beat with the model (the set being the active bank after the handshake
cycle's writes), reads the whole bank at intervals, times a load with
``init_valid_i`` held and a copy with room, and resets the store in
mid-traffic, also during a copy, with a load started in the first cycle after
the reset. It runs 40,000 cycles on a fixed seed in Verilator
(``--binary --assert --timing``) and in the simulator.
