slp_rdo microarchitecture
=========================

``slp_rdo`` is a pipeline from the request stream to the result stream. The
port decodes one item per cycle and hands residual blocks and records to the
encoder walks, which turn them into bin groups. The port merges the walks'
groups with the syntax bins of the items in request order, tags each group
with its candidate's overlay, and sends one group per cycle to the cost
engine. The cost engine reads states through the overlay, adds each bin's
cost to R and writes the advanced states back. At the last group of a
candidate it hands R to the pick unit, which forms J, compares it with the
best so far and sends the results. The store holds the base and the
overlays, and the memory unit moves table beats and state sets between the
bus and the store.

.. code-block:: text

   req --> slp_rdo_port --groups--> slp_rdo_cost --rate--> slp_rdo_pick --> rsp
             |   ^  |                 |     ^                ^   |
             |   |  +--marks----------|-----|----------------+   | store commands
         blocks  groups              reads/writes              v
             v   |                    +--> slp_rdo_store <-----+
          slp_hevc_enc                          ^
          slp_avc_enc             base beats    |
                                 slp_rdo_mem <--+--> AXI4
                                 slp_rdo_regs <----> APB4

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Contents
   * - ``slp_rdo``
     - top level: reset synchronizer, units, walks, result counters
   * - ``slp_rdo_regs``
     - APB4 registers, interrupt, first error and counters
   * - ``slp_rdo_mem``
     - AXI4 manager: table header beats, base reads, save writes, bus
       timeout, setup and save results
   * - ``slp_rdo_port``
     - item decoder, framing and its recovery, walk hand-off, group merge
       in request order, overlay claims, marks to the pick unit
   * - ``slp_rdo_cost``
     - cost rows built from the table beats, state reads through the
       overlay, bin costs, state updates, R per candidate
   * - ``slp_rdo_store``
     - base set and three overlays in flops, claims, clears, merge, base
       beats for the memory unit
   * - ``slp_rdo_pick``
     - λ·R in a pipelined multiplier, J, best candidate, results in order,
       store commands
   * - ``slp_hevc_enc``, ``slp_avc_enc``
     - the CABAC encoder walks, from the same files; ``slp_hevc_enc`` is
       built with ``DrainOnHalt`` and ``BlockGroups``, and ``slp_avc_enc``
       takes its neighbor flags from the unit with parameter ``NbrFromUnit``

Top level
---------

``slp_rdo`` releases the pin reset through one ``slp_rst_sync``, and every
unit and both walks run on the synchronized reset. The top adds little
logic of its own:

* The request stream is held while a table load runs or the cost engine
  builds its rows (``loading_o`` of the memory unit or ``tbl_busy_o`` of the
  cost engine). The top gates the port's ``req_valid_i`` and
  ``req_ready_o`` with these, because the port has no input for them.
* ``rsp_taken_i`` of the port is the handshake of the block's result
  stream.
* ``STATUS.BUSY`` is high while the port, the cost engine, the pick unit,
  the memory unit or a walk is not idle.
* ``slp_avc_enc`` runs with ``NbrFromUnit`` set and takes the unit item's
  flags on ``nbr_i``. Its line buffer ports are tied off.
* The port counts blocks by the walks' ``done_valid_o`` and the checked
  pulse (``checked_o``) of ``slp_hevc_enc``, so ``done_cbf_o`` and
  ``done_sb_count_o`` of both walks are left open.
* The port's stall cause (``stall_cause``) has no load in the block. It is
  there for a testbench to read by hierarchy.

Overlays
--------

Each of the three overlays holds 512 states and 512 valid bits. An overlay
is claimed by the port at a candidate begin and stays claimed until the pick
unit clears it. A claimed overlay has exactly one owner at a time: the
running candidate (working), the candidate under comparison (pending) or
the best candidate of the open decision (best). The port claims only an
overlay that is clear and unclaimed, so a candidate begin waits while all
three are claimed. That happens only when the candidate two before it is
still being compared, which a candidate of a few groups meets.

The cost engine reads a state from the group's overlay where its valid bit
is set and from the base otherwise, and writes only to the group's overlay.
The pick unit, once a comparison resolves, either clears the old best and
keeps the pending overlay as best, or clears the pending overlay. At the end
of a decision it merges the best overlay into the base if the decision
commits, and clears it. A merge copies every valid state of one overlay into
the base in one cycle. A clear resets the valid bits and the claim in one
cycle.

Unit interfaces
---------------

Streams are valid and ready handshakes: a transfer happens in a cycle where
both are high, and valid never waits on ready. Every name below is a port of
the unit, with ``_i`` and ``_o`` as in the RTL.

Port to cost engine (``slp_rdo_group_t``)
    ``group_o``, ``group_valid_o``, ``group_ready_i``. A group carries one
    bin group in the encoder engine's format (``slp_enc_bin_t``: one or two
    regular bins, up to 16 bypass bins, or a terminate bin), the overlay of
    its candidate, and ``last`` on the candidate's final group. A candidate
    with no bin sends one group with ``has_bins`` 0 and ``last`` 1, so the
    cost engine returns exactly one rate per candidate. The first group of
    a candidate may follow the last group of the one before in the next
    cycle.

Port to pick (``slp_rdo_mark_t``)
    ``mark_o``, ``mark_valid_o``, ``mark_ready_i``. In request order: a
    ``MarkDecBegin`` (tag, λ, commit) per decision, a ``MarkCandEnd``
    (distortion, index, overlay, status) per candidate, pushed no later than
    the cycle its last group is taken, and a ``MarkDecEnd`` (status) per
    decision. The pick unit queues at least eight marks.

Cost engine to pick (``slp_rdo_rate_t``)
    ``rate_o``, ``rate_valid_o``, ``rate_ready_i``. One R per group with
    ``last``, after every write of that candidate has reached the store.

Pick to store (``slp_rdo_store_cmd_t``)
    ``store_cmd_o`` with ``store_cmd_valid_o``, applied at the clock edge:
    first the merge, then the clears.

Port and store claims
    The store offers ``claim_ready_o`` and ``claim_overlay_o``, the lowest
    clear and unclaimed overlay. The port pulses ``claim_i`` to take it.

Cost engine and store
    Two state reads and two state writes per cycle (``slp_rdo_rd_t``,
    ``slp_rdo_wr_t``), each naming an overlay. Their timing is internal to
    the pair and described with the cost engine.

Memory unit and store (``slp_rdo_base_beat_t``)
    ``base_wr_o`` with ``base_wr_valid_o`` writes 16 states of one beat of
    a set into the base. ``base_rd_index_o`` selects a beat and
    ``base_rd_i`` returns its 16 states in the same cycle.

Memory unit and cost engine (``slp_rdo_tbl_beat_t``)
    ``tbl_start_o`` invalidates the rows. ``tbl_beat_o`` with
    ``tbl_beat_valid_o`` delivers beats 16 to 40 of the table image, each
    with its index. ``tbl_end_o`` with ``tbl_ok_o`` closes the load. The
    cost engine then builds its rows, with ``tbl_busy_o`` high, and raises
    ``tables_valid_o`` if the load was good.

Port and memory unit (``slp_rdo_cmd_t``)
    ``cmd_o``, ``cmd_valid_o``, ``cmd_ready_i``. A command carries a setup
    or save with its checked fields, or the error the port found in it
    (field range, alignment, tables), which the memory unit answers without
    a bus access. ``mem_hold_i`` is high from the cycle after a command is
    taken until the base is complete (setup) or copied (save). The memory
    unit sends the result of every command on ``mem_rsp_o`` (valid and
    ready) to the pick unit, and ``mem_rsp_pending_o`` is high from the
    command to the cycle its result is taken.

Result order
    The memory unit's result bypasses the pick unit's output queue and
    leaves whenever it is valid. The queue's head leaves only while
    ``mem_rsp_pending_i`` is low. Because the port issues a command only
    once every earlier result has been taken at the block's output
    (``rsp_taken_i``), everything in the queue while a memory result is
    pending is later in request order, so the order holds, and later
    decisions keep running until the queue is full.

Decisions
    The pick unit pulses ``dec_done_o`` once a decision's result is queued
    and its merge and clears are applied. The port counts the committing
    decisions whose ``dec_done_o`` has not come, and holds the first group
    of every decision while that count is not zero.

Table load and port
    The port's ``idle_o`` is low in a cycle where it takes an item, so a
    ``CTRL.TABLE_LOAD`` write in that cycle is rejected.

Port
----

The port decodes the item at its input in one cycle and either consumes it,
or holds it while its unit is not ready. It keeps the framing state (decision
open, candidate open, candidate index, statuses) and the setup's
configuration. It counts the results owed downstream, so a setup or save is
issued only once the count is zero, and ``STATUS.BUSY`` derives from it.

Residual items go to the walk of the set standard as soon as it takes them.
The H.265 walk queues blocks, so it can start the next candidate's first
block while the last block of the candidate before is still issuing groups.
A block of the next candidate is handed over only once the walk has pulsed
``checked_o`` for every block handed before it, that is once every record of
the earlier candidates has passed the walk's checks. A walk error then
always belongs to the newest candidate in the walk. Its abort flushes the
whole walk, so it waits until the blocks of earlier candidates have issued
their last groups, and the walk is built to keep issuing checked items while
it is halted. The H.264 walk takes one block at a time, so there a block of
the next candidate waits for the last group of the block before it. The port
keeps an ordered queue of the sources of groups (a syntax group, or a block
of the walk with its overlay) and the candidate ends, and merges walk groups
and syntax groups in that order. A unit item goes to the walk after every
block before it. The port holds a candidate's most recent group until the
next group of that candidate or its end is known, and sets ``last`` on the
final group then. A syntax group behind a block waits until the walk has
issued the block's last group. After a walk error the port aborts the walk,
discards its groups up to the candidate's end and re-arms it before the next
block.

Cost engine
-----------

The cost engine follows the encoder engine's context stage. It reads the
states of a group through the overlay, selects the cost rows of those
states, adds the costs and writes the advanced states. A state written by
one group is forwarded to the next groups of the same candidate by selecting
among rows already fetched, so no table lookup follows a state update.
Forwarding compares overlays as well as contexts, so a candidate's first
group never sees a state of the candidate before it.

The cost rows are built at table load, per state σ: the two successors, the
costs of σ and the costs of both successors, so two bins of one context are
chained within one cycle. R accumulates in a saturating register.

Pick unit
---------

For each ``MarkCandEnd`` the pick unit waits for the candidate's rate, forms
λ·R in a multiplier split into stages, adds D, compares J with the best so
far, sends the candidate's result and the store command. A decision end
sends the decision's result and, with commit and status ``RdoOk``, merges
the best overlay. Results pass through an output queue, so a held result
stream stops the pipeline only once the queue is full.

Memory unit
-----------

The memory unit serves one command at a time. A base read is two 16-beat
read bursts, both in flight (an initial-state block that crosses a 4 KB
boundary is split at it), with every beat written straight into the base.
A save copies the base into a 512-byte write buffer, issues each write burst
once its 16 beats are buffered, and answers when both write responses have
arrived. A setup that reads waits for the responses of every earlier save.
The table load reads beats 16 to 40 of the table image in bursts that end at
a 4 KB boundary or after 16 beats, and streams them to the cost engine.
