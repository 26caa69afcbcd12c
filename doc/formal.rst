Formal verification
===================

Six units of the CABAC block and four of ``slp_rdo`` are proved with
SymbiYosys, each job in its own folder under ``formal/``. A folder holds the SymbiYosys job, a harness module that
instantiates the unit and states its properties, and a bind file that states
the same properties as concurrent assertions for simulation. The harness
drives every input of the unit freely. Inputs are constrained only by the
documented contracts of the unit's neighbors, and every such assumption is
checked as an assertion in the bind file, so simulation of the whole engine
tests it.

``make formal`` runs every task of every job, each under a time limit of
``FORMAL_TIME_LIMIT`` seconds (600 by default), and writes one result line per
task to ``$(BUILD)/formal``. The target fails on any line that is not a pass,
which includes a failed, undecided or errored proof, a time-out and a missing
tool. The tools are SymbiYosys with Yosys and its ``read_slang`` front end, the
solvers yices and bitwuzla, and abc.

Method
------

Yosys reads the harness through ``read_slang``, which accepts immediate
assertions and a clocked assertion of one expression, so the harness states
its properties as immediate assertions in clocked blocks. The assertions of
the RTL itself are compiled out in this flow.

A property about every request, column, context or burst is proved for one of
them chosen by the solver. A free input selects it and is held constant by an
assumption against a registered copy of itself, and counters of the handshakes
at the ports locate it. Because the choice is free, the proof holds for each of
them. Every harness starts in reset and leaves ``rst_ni`` free afterwards, so
resets in mid-traffic are part of every proof.

The proofs of the CABAC block are unbounded, and those of ``slp_rdo`` are
bounded (see below). Four jobs use k-induction, for which the harness
adds auxiliary invariants that relate the unit's internal state to the
harness's counters and copies (queue pointers and counts, the position of the
watched item, the watched entry of a memory). They are proved like every
other assertion and add no assumption. The FIFO proof uses property-directed
reachability and needs none. A k-induction job whose step fails without a
counterexample from its base case reports the proof as undecided, which fails
the target. A deeper ``depth`` in the job then shows whether a real trace
exists.

Every job also has a ``cover`` task whose cover statements show that the
interesting cases are reachable under the assumptions (a full queue, the
largest number of bursts in flight, a snapshot taken in the cycle of a write),
so that no assertion holds only because its condition never occurs.

Results
-------

Times are for one task at a time on one machine. The tasks of the CABAC block
together take about four minutes.

.. list-table::
   :header-rows: 1
   :widths: 14 20 36 30

   * - Job
     - Unit and size
     - Method
     - Result
   * - ``fifo``
     - ``slp_fifo``, width 4, depth 4
     - abc PDR, unbounded
     - proved in 8 s, 3 covers reached by step 12
   * - ``port_dec``
     - ``slp_port_dec`` with ``slp_port_front``, ``slp_port_check``,
       ``slp_port_snap`` and ``slp_port_rob``, as built
     - k-induction, depth 10, yices
     - proved in 21 s; the task without a soft reset in the begin
       handshake proved in 21 s; 7 covers reached by step 14
   * - ``nbr``
     - ``slp_nbr`` with a model of the macro
     - k-induction, depth 10, yices
     - proved in 2 s, 5 covers reached by step 8
   * - ``ctx``
     - ``slp_ctx``, 512 contexts, two banks
     - k-induction, depth 2, bitwuzla
     - proved in 63 s, 5 covers reached by step 3
   * - ``axi``
     - ``slp_axi`` with all its streams
     - k-induction, depth 2, yices
     - proved in 14 s, 7 covers reached by step 14 in 62 s
   * - ``arith_wr``
     - ``slp_arith_dec`` and ``slp_arith_enc``, free table rows
     - k-induction, depth 8, yices
     - proved in 12 s (decoder) and 3 s (encoder), 2 covers each reached
       by step 4
   * - ``rdo`` (``roles``, ``core_cover``)
     - ``slp_rdo_cost``, ``slp_rdo_store`` and ``slp_rdo_pick`` (mark queue
       and result queue of two), free cost rows, store reads cut
     - bounded, depth 22, abc bmc3
     - no failure up to step 22 in 311 s, 8 covers reached by step 17
       in 506 s
   * - ``rdo`` (``reads``)
     - the same three units, contexts 0 and 1
     - bounded, depth 18, abc bmc3
     - no failure up to step 18 in 340 s
   * - ``rdo`` (``port``, ``port_cover``)
     - ``slp_rdo_port`` with a queue of two and two walk blocks, abstract
       walk
     - bounded, depth 12, abc bmc3
     - no failure up to step 12 in 106 s, 5 covers reached by step 9 in
       11 s

FIFO
----

The harness counts pushes and pops modulo 8 and watches one entry by its push
index. Three properties hold:

* ``count_o`` equals the pushes not yet popped and never exceeds the depth;
* the watched entry is popped at its own pop index and carries the data it was
  pushed with, so nothing is lost, duplicated or reordered;
* while ``pop_ready_i`` is high, an entry leaves within as many cycles as the
  FIFO is deep.

``clear_i`` is free. The proof covers the one size above. Wider data only adds
bits that move together, but other depths, including those that are not a
power of two, are covered by simulation only.

Syntax port
-----------

The harness numbers accepted requests and taken responses modulo 16 and
watches one request by its number. It also counts the engine results that each
requester has in flight. The properties are these:

* a response is presented only while one is owed, and at most 11 are owed
  (input queue, reorder buffer and response register);
* while ``drain_i`` is high, ``idle_o`` is high only when no response is owed;
* the response with the watched number echoes the watched request's op, so
  every accepted request gets exactly one response, in request order;
* the two walks are never granted in one cycle, the port's own request is
  accepted only while no walk result is in flight and a walk request only while
  no own result is, and a walk request reaches the engine unchanged;
* ``stall_cause_o`` has exactly one bit set while ``job_active_i`` is high and
  none otherwise;
* an offered snapshot stays offered until it is taken unless ``abort_i`` or
  ``drain_i`` is high, and no engine request is accepted from the offer until
  the copy is done.

The contracts assumed of the neighbors are these:

* ``job_start_i`` is high exactly in the cycle after a cycle in which
  ``begin_o`` and ``head_valid_i`` are both high;
* ``drain_i`` stays high until the engine reset, and may still be high in the
  first cycles after it;
* ``abort_i`` stays high until the next ``job_start_i``;
* the engine answers accepted requests only, drops a request presented while
  ``abort_i`` is high and every result in flight on ``abort_i``, and accepts a
  request only while it holds at most two results.

The ``prove`` task first failed. A soft reset that started in the cycle of
``begin_o`` stopped ``slp_job`` from offering the head, so ``job_start_i``
never came, and the begin, which had left the input queue without a reorder
buffer entry, was never answered. With that case excluded, a second one was
found: when ``drain_i`` was high in the cycle of ``job_start_i``, the drain
popped the next request and the begin's entry was written in its place. The
port now writes the begin's entry before any queued request is popped, and
answers it ``RspAborted`` when the drain comes first, so both tasks prove
every property. The ``exclude_start_drain`` task is kept as the proof of the
other properties under the old assumption.

Response values, status codes, ``cbf`` and ``sb_count``, the job end, errors,
``blocks_o``, ``wait_o`` and the snapshot kind are not covered. ``idle_o`` outside a
drain is not checked either.

Neighbor line buffer
--------------------

The harness watches one word of the memory, which holds columns 2k and 2k+1,
and keeps the last flags written to both columns. The macro is replaced by a
model in the job folder that stores the watched word exactly and returns any
value for a read of another word and for every cycle that does not follow a
read. The read data is used only in the cycle after a read, so a use at any
other time shows up as a wrong response. The properties are these:

* a read is answered in the next cycle, and a read of a watched column returns
  the flags last written to it;
* every memory write of the watched word carries the last flags written to both
  of its columns, so no word is written with a stale half;
* a request that misses the held word reads its word from the memory in the
  cycle it is taken, and the fill uses the read of the cycle before, so the
  memory is never asked to read and write in one cycle;
* as long as requests come only between ``job_start_i`` and ``job_end_i``, a
  request held unchanged is taken within two cycles.

The only contract assumed is that ``rd`` and ``wr`` are never both set. After a
reset the flags of a column count as unknown until it is written again. The
proof does not use the flop branch of ``slp_ram_1p`` and does not check
``idle_o``.

Context store
-------------

The harness watches one context and keeps its state in both banks as the unit
contract defines it, together with the expected ``idle_state_o`` and the
progress of a load. The properties are these:

* every read port returns the last value written to the watched context in the
  active bank, where ``wr_i[1]`` wins over ``wr_i[0]`` and a swap overrides
  the writes of its cycle;
* a swap from ``IdleTable`` makes the loaded state active (byte ``i`` of beat
  ``b`` is state ``16*b+i``);
* ``snap_ready_o`` and ``snap_busy_o`` follow the copy handshake, the copy
  sends 32 beats on consecutive cycles with ``last`` on the final one, and
  the watched context's byte in its beat is the active state, including the
  writes of the handshake cycle;
* ``idle_state_o`` follows the priority table of the unit contract.

The contracts assumed are that ``swap_i`` never falls in ``IdleLoading`` and
that neither a swap nor a write comes while a copy runs.
The state of a context that has not been written or loaded since reset, and
the data of a load that ends with an error beat, are not checked, and neither
is the timing of ``init_ready_o``. A load takes 65 cycles, beyond the depth of
the cover task, so a swap from ``IdleTable`` is proved but shown reachable only
by the unit test, and the cover task shows a swap that overrides a write
instead.

AXI master
----------

The harness counts bursts in flight per ID, as the slave sees them, and watches
one write burst, picked freely at its AW handshake, from its AW length to the W
beats of the same burst, which may run one burst ahead of the AW. The
properties are these:

* every AR and AW has 16-byte beats, is INCR, and stays inside a 4 KB page;
* the watched burst gets exactly AWLEN + 1 W beats, with WLAST on the last one
  only;
* at most eight read bursts (AR handshake to the last R beat) and eight write
  bursts (AW handshake to B) are in flight;
* AR, AW and W keep valid high with a stable payload until ready.

The slave is assumed to answer R only for an ID with a read burst in flight, to
answer B only for an ID with a write burst in flight and only once the W data
of a burst is complete, and to hold B with its payload while ``axi_bready_o``
is low. The stream commands, their data, ``drain_i`` and the bus timeout are
free. The number of R beats per burst, the data, WSTRB, the packets on the
stream side, timeouts and error reports are not covered.

Context writes
--------------

The job proves for each engine that ``ctx_wr_o[0]`` and ``ctx_wr_o[1]`` never
write one context in the same cycle, so the context store's rule that port 1
wins is never needed. Every input is free except that a decoder request
never names the first bin's context by index for its second bin (the
specification forbids it, and ``next_index_distinct`` asserts it in every
simulation). The harness starts in reset.
The extended rows are replaced by ``rows_free.sv``, whose outputs the job
leaves undriven and sets free in every cycle, so the proof holds for any
table contents and load timing.

In the decoder the property rests on the second port writing only for
``NextIndex``. The harness adds one auxiliary invariant: while a group is
held, a second context written by index differs from the first. In the
encoder the second port writes only when the two contexts differ, so the
property holds in every state. The cover tasks show both ports writing in
one cycle and a same-context pair writing once (encoder). With the second
port also writing for ``NextSame`` the decoder task fails at step 4, so the
proof is not vacuous.

The concurrent form is the assertion ``one_write_per_context`` in
``slp_arith_ctx_dec`` and ``slp_arith_enc`` itself, which every simulation of
the engines checks, so the job has no bind file.

Rate-distortion engine
----------------------

The ``rdo`` job has two harnesses. ``rdo_core_props`` instantiates the cost
engine, the store and the pick unit and drives them from a small model of the
request port, which follows the port's contract: it claims the overlay that
the store offers at a candidate begin, tags every group with it, sends the
candidate's end mark no later than the cycle its last group is taken, and
holds the first group of a decision while a committing decision has not had
its ``dec_done_o``. A candidate begin may claim while the last group of the
one before is still owed, and the next candidate's first group may follow
that last group in the next cycle. A model of the memory unit answers setups
and saves, writes base beats only while a setup is pending, and starts a
command only once every earlier result has been taken. The cost rows are
replaced by ``cost_rows_free.sv``, which offers one free row for every state
in every cycle, so costs, successors and the comparisons in the pick unit
are all free.

The harness keeps a count of the candidates that hold each overlay (claimed
and not yet compared), a count of the regular groups of each overlay whose
write has not yet reached the store, and the watched context's state in the
base and in each overlay as the writes, clears and merges leave it. The
results are numbered in request order, and one result number is watched.
The properties are these:

* an overlay is held by at most one role, where the roles are the
  candidates not yet compared and the best candidate of the open decision,
  and a clear never hits an overlay that is held or that has a write in
  flight;
* a claim never takes an overlay with a write in flight, and every write
  goes to an overlay held by a candidate not yet compared, so a write never
  reaches another candidate's overlay (RD1);
* a group in the row stage of the cost engine sees, for the watched context,
  the state of its own overlay if the candidate wrote it, including a write
  of the same cycle, and the base otherwise (RD1);
* a merge never meets a group being taken or in any stage of the cost
  engine;
* a result is sent only while one is owed, and the watched result has the
  kind, tag and candidate index of the request that owes it.

The ``roles`` task cuts the store's read data free, so the store's state
arrays leave the proof and the first four properties other than the read
property are checked to depth 22. The ``reads`` task keeps the whole store
and checks the read property to depth 18. To keep it within the time limit,
its groups use contexts 0 and 1 only, so the other 510 entries of the store
drop out. Every entry is built from the same generate body, so the
result carries over to any pair of contexts. The base keeps its value through
reset, so the harness starts from whatever the store's base holds. The
``core_cover`` task shows that every overlay can be claimed at once, that an
overlay is claimed again after a clear while a best candidate is held, that
a group takes a forwarded state within its candidate, that a candidate's
first group follows the last group of the candidate before on the same
context in another overlay, that a merge copies a written state, and that a
committed decision result and a held result behind a save are sent.

``rdo_port_props`` instantiates ``slp_rdo_port`` alone, with a queue of two
entries and two walk blocks. Both walks are one abstract walk that issues
groups, ends blocks and reports errors only while it holds a block, holds a
group until it is taken, and drops its blocks on ``walk_abort_o``. The store
offers any overlay that no candidate holds, the pick unit answers
``dec_done_i`` only for a decision end it has taken, and ``rsp_taken_i``
comes only for a result that has left the port. The harness computes the
results that the interface specification owes for the items on the request
stream. Because the port closes an open candidate or decision before it takes
the item that closes it, and a held item stays on the stream, the closes are
counted from the item's first cycle and its own result from its take. The
properties are these:

* every end mark (candidate or decision) and every setup or save command
  leaves only while a result is owed, and never two in one cycle;
* the watched end has the kind of the request that owes it, and a
  candidate's end mark carries that candidate's index and a decision's its
  tag (RD3).

The port task leaves out bypass, terminate and unit items, which take the
same paths as a regular bin, and holds the item data above bit 17 at zero.
The ``port_cover`` task shows a fourth result, a candidate result with index
1, a command after two other results, a setup closing an open candidate and
a candidate end outside a decision.

The proofs are bounded because neither harness carries the invariants that
k-induction would need, and the abc PDR engine did not converge on the
``roles`` task within ten minutes. The depths were chosen so that each task
ends within ``FORMAL_TIME_LIMIT`` on a shared machine. The ``rdo`` times above
were taken two tasks at a time with other jobs running. ``core_cover`` comes
closest to the limit, and bitwuzla was no faster on it than yices. The cover task reaches a fourth
candidate claiming an overlay that the pick unit cleared at step 16, and two
candidates in different overlays meeting in the cost engine's stages at step
8, within the depths of ``roles`` and ``reads``. Step 13 of the port task
alone takes about five minutes, so its depth of 12 covers request streams of
up to ten items after reset, enough for a fourth result to leave the port
(step 9 of the cover task).

With the overlay compare taken out of the cost engine's row-stage forwarding
(the fault of RD1), the ``reads`` task fails at step 8.

Simulation
----------

Each bind file defines a checker module and binds it into every instance of
its unit. The checker tracks every item instead of a watched one (a copy of
the whole line buffer and of both context banks, a queue of the owed ops and of
the AW lengths) and states each property as a concurrent assertion that
reports with ``$error``. The contracts that the proof assumes are assertions
there.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - File
     - Bound to
     - Simulation runs
   * - ``formal/fifo/slp_fifo_props_bind.sv``
     - ``slp_fifo``
     - top-level tests of both variants
   * - ``formal/port_dec/slp_port_dec_props_bind.sv``
     - ``slp_port_dec``
     - top-level tests of the decoder
   * - ``formal/nbr/slp_nbr_props_bind.sv``
     - ``slp_nbr``
     - top-level tests of both variants
   * - ``formal/ctx/slp_ctx_props_bind.sv``
     - ``slp_ctx``
     - top-level tests of both variants
   * - ``formal/axi/slp_axi_props_bind.sv``
     - ``slp_axi``
     - top-level tests of both variants
   * - ``formal/rdo/slp_rdo_props_bind.sv``
     - ``slp_rdo``
     - top-level tests of ``slp_rdo`` under ``make coverage``

The ``slp_rdo`` checker keeps the base and all three overlays in full, checks
every read of the row stage, and recomputes the results owed from the request
stream with the rule for closes of the port harness. It reaches the pick
unit's compare stage and the cost engine's row stage through the instance
names in its bind statement. The contracts that the core harness assumes of
the port are assertions there: an end mark no later than its candidate's last
group, groups only on an overlay that a candidate holds, and base writes only
while the cost engine is empty.

The top-level tests compile the bind files after the testbench files, in the
simulator and in Verilator. The encoder does not contain ``slp_port_dec``, so
its runs leave that file out. The unit tests drive their units from
behavioral models that do not keep every contract above, so they do not
include the bind files.
