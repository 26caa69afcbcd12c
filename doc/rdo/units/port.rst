Request port
============

``slp_rdo_port`` decodes the request stream one item per cycle, keeps the
framing of decisions and candidates, hands residual blocks, records and H.264
units to the encoder walks, and merges the walks' bin groups with the syntax
bins in request order. Every group it sends to the cost engine carries the
overlay of its candidate. It also issues setups and saves to the memory unit
and pushes the marks that the pick unit needs to form results.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``slp_rdo_port``
     - item decode, framing state, candidate fields per overlay, setup and
       save checks, walk hand-off, walk aborts, results owed, stall cause
   * - ``slp_rdo_port_queue``
     - source queue, staged walk group, group and mark registers, the hold
       behind committing decisions

The walks ``slp_hevc_enc`` and ``slp_avc_enc`` are instantiated by the top
level. ``slp_avc_enc`` is built with ``NbrFromUnit`` set, so it loads its
neighbor and own coded_block_flags from each unit and keeps no line buffer.

Item decode
-----------

The item at the input is decoded against the framing state in the cycle it
arrives. It is either taken, or held while the unit it needs is not ready:
the walk, a free queue entry, an overlay claim or the memory unit. No item is
taken while ``mem_hold_i`` is high, nor in the cycle in which the walks are
re-armed.

Syntax items become one group each. A regular bin is a ``BinRegular`` group
of count 1 with both context fields set to its context, a bypass item is one
``BinBypass`` group of its count (up to 16), and a terminate item is a
``BinTerminate`` group. A unit item goes to ``slp_avc_enc`` in an H.264
setup and is taken without effect in an H.265 setup. A residual item goes to
the walk of the set standard, and its records follow it as record beats with
``lo`` 0, ``count`` 16, ``last`` 0 and ``err`` 0.

The port counts the records of the block itself. The first record after a
residual item is the header, and its sub-block count (bits [30:24]) sets the
number of beats still due to twice that count. Any other item while beats
are due, or a record while none are, is a record order error.

Framing
-------

The framing state holds whether a decision and a candidate are open, the
decision's tag, λ, commit flag and status, the candidate count of the
decision, the open candidate's overlay, whether the candidate has sent a unit
item, and the record beats due. The index, distortion and status of each
running candidate are kept per overlay, because an overlay belongs to one
candidate from its claim until the pick unit clears it, so the status can
still change after the candidate's end was decoded.

Items that close something are carried out over several cycles, one closure
per cycle, and the item is taken in the cycle its own action is done. A setup
inside a candidate, for example, closes the candidate, then the decision,
then waits for the results owed to reach zero and issues its command. Each
closure counts one result owed. The outcomes follow the framing and error
tables of the slp_rdo interface specification. A status once set is kept, so
a candidate closed after an error reports that error. The one exception is a
walk error that replaces an error of the port, as described under walk
hand-off.

A candidate begin claims the overlay on ``claim_overlay_i`` by pulsing
``claim_o`` and waits while ``claim_ready_i`` is low. The 257th candidate
begin of a decision claims nothing and is a stray item.

Stray items are taken and reported on ``err_o`` with code ``RdoErrStray``
and the tag of the open decision, or 0 outside a decision.

Setups and saves
----------------

A setup or save is issued on ``cmd_o`` only outside a decision and once the
results owed are zero. The count rises by one for each command, candidate
end and decision end, and falls on ``rsp_taken_i``. The setup checks run in
the order field ranges, address alignment (``SrcSaved`` only) and tables
valid, and their first failure is put in ``cmd_o.err``. A save checks its
alignment only, because the memory unit checks the base. A setup that passes
its checks sets the standard, ``field_pic`` and ``sign_hiding`` for later
candidates and re-arms both walks with ``walk_start_o``.

Source queue
------------

``slp_rdo_port_queue`` holds up to eight entries in request order. An entry
is a syntax group, a walk block, a candidate end that could not be merged, or
a decision begin or end. A candidate end sets ``last`` on the candidate's
most recent entry when that entry is still queued, and otherwise queues an
end entry, which sends a group with ``has_bins`` 0. The most recent group of
a candidate is held until the next entry or its ``last`` flag is known, so a
candidate with bins never ends on an empty group.

Walk groups pass through a one-entry stage that records the walk's done
pulse with the group, so the final group of a block is known before it
leaves. A block entry sends the staged groups until that final group, then
leaves the queue. A syntax entry behind a block therefore waits for the
block's last group.

A group whose entry carries ``last`` loads the candidate's ``MarkCandEnd``
into the mark register in the same cycle. ``group_valid_o`` of that group is
high only while the mark has left or leaves in the same cycle, so the pick
unit sees every candidate end no later than its last group. Decision begin
and end entries load their marks when the mark register is free.

Walk hand-off
-------------

The port counts the blocks it has handed to the walk and not yet seen end
(``done_i``), and keeps the overlay of the newest candidate among them. A
residual item of that candidate is handed over while fewer than
``WalkBlocks`` blocks are in the walk. A residual item of another candidate
waits for a condition that depends on the walk:

* ``slp_hevc_enc`` takes the block once every block in the walk has passed
  its record checks. The port counts the blocks handed to it against its
  ``hevc_checked_i`` pulses, and the block is handed over when the two
  counts are equal.
* ``slp_avc_enc`` takes the block once every block in the walk has issued
  its last group.

The H.265 walk checks its blocks in order and raises no error for a block
after that block's checked pulse. Every walk error therefore belongs to the
newest candidate in the walk, while the blocks of earlier candidates only
issue their groups. A unit item is taken by ``slp_avc_enc`` only between
blocks, which places it after every block before it.

A walk error (``err_i`` of the walk of the set standard) or a block whose
records cannot arrive any more (a record order error or a closure while
beats are due) aborts the walk: ``walk_abort_o`` and ``walk_start_o`` are
pulsed together, which flushes and re-arms the walk. Because the flush
clears every stage, the abort waits until each block of an earlier candidate
has issued its last group. When the port hands over the first block of a
candidate, it notes the number of blocks still in the walk, and each done
pulse takes one off that number. The abort is pulsed in the cycle after the
error if the number is zero, and otherwise in the cycle after the done pulse
that brings it to zero. No item is taken while the abort waits.
``slp_hevc_enc`` is built with ``DrainOnHalt`` set, so its emit stage goes
on issuing the checked items after the error, and with ``BlockGroups`` set,
so no group holds bins of two blocks.

The candidate that owns the newest blocks takes the walk error mapped as
below, unless it already holds an error. Its block entries in the queue are
then dead. They send no group, except that a dead entry carrying ``last``
sends an empty group and the end mark. A group already staged from a block
that ended before the abort is kept.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Walk error
     - Candidate status
   * - ``ErrRecordEmpty``
     - ``RdoErrRecordEmpty``
   * - ``ErrSignParity``
     - ``RdoErrSignParity``
   * - ``ErrRecordUnderrun``
     - ``RdoErrRecordOrder``
   * - any other code
     - ``RdoErrRecordField``

An error that the port finds in a candidate (a context range, field or
record order error, or a closure) can meet blocks of the same candidate that
the walk has not finished checking. Their records came first in request
order, so a walk error in one of them sets the status. With its error the
port notes the number of pending blocks: the candidate's blocks handed to
``slp_hevc_enc`` and not yet checked, or handed to ``slp_avc_enc`` and not
yet ended, less the block whose records are still due. Each
``hevc_checked_i`` pulse, or each done pulse in an H.264 setup, takes one off
the number. A walk error while the number is not zero is mapped as above and
replaces the port's status at the abort. An abort caused by records that
cannot arrive also waits until the number is zero or the walk has reported
an error. A port error that needs no abort lets later items through, and the
next candidate's first block waits for the checks as before.

The wait is bounded. The port counts the beats of a block from its header
as the walk does, so every pending block already holds all of its records
and the walk checks it without further items. The block whose records are
still due never completes and is not waited for. Of its checks only the
header check can come before the port's error, and both walks report it in
the cycle after the header beat is taken, which is no later than the cycle of
the port's error. A walk error in that cycle therefore wins when pending
blocks remain or when it is a header error (any H.264 error, or
``ErrRecordField`` of the H.265 walk). A sub-block error of the incomplete
block does not, so the port's error stands, as it does once the abort
is under way.

Holds
-----

The queue counts the decision ends pushed to the pick unit whose
``dec_done_i`` has not come. When a committing decision end is pushed, the
number of ``dec_done_i`` pulses up to and including its own is kept, and no
group enters the output register until that number is zero. The hold
follows the decision's commit flag whatever its status.

``stall_o`` names one cause in every cycle in which no group is taken, in
this order of precedence: a group held by the cost engine or by its end mark
(``pick``), a setup or save waiting or the memory unit holding the port
(``command``), a commit hold (``merge``), a candidate begin waiting for an
overlay (``overlay``), a block entry without a staged group or a walk abort,
waiting or under way (``walk``), and otherwise ``request``. ``idle_o`` is high when no decision is
open, no result is owed, the queue and the walks hold nothing and no item is
taken in the cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, asynchronous active-low reset
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     -
     - request stream (``slp_rdo_req_t``)
   * - ``tables_valid_i``, ``base_valid_i``
     - in
     - cost rows and base valid, sampled at setups and decision begins
   * - ``cmd_o``, ``cmd_valid_o``, ``cmd_ready_i``
     -
     - setup and save commands (``slp_rdo_cmd_t``)
   * - ``mem_hold_i``
     - in
     - memory unit holds later items
   * - ``rsp_taken_i``
     - in
     - one result taken at the block's output
   * - ``claim_ready_i``, ``claim_overlay_i``, ``claim_o``
     -
     - overlay claim at a candidate begin
   * - ``group_o``, ``group_valid_o``, ``group_ready_i``
     -
     - bin groups to the cost engine (``slp_rdo_group_t``)
   * - ``mark_o``, ``mark_valid_o``, ``mark_ready_i``
     -
     - marks to the pick unit (``slp_rdo_mark_t``)
   * - ``dec_done_i``
     - in
     - a decision's result is queued and its merge applied
   * - ``walk_start_o``, ``walk_abort_o``, ``walk_cfg_o``
     - out
     - re-arm and abort of both walks, and their ``slp_job_cfg_t``
       (``standard``, ``field_pic``, ``sign_hiding``)
   * - ``resid_o``, ``rec_o``
     - out
     - residual request and record beat, shared by both walks
   * - ``hevc_resid_valid_o``, ``hevc_resid_ready_i``
     -
     - residual request to ``slp_hevc_enc``
   * - ``hevc_rec_valid_o``, ``hevc_rec_ready_i``
     -
     - record beat to ``slp_hevc_enc``
   * - ``hevc_group_i``, ``hevc_group_valid_i``, ``hevc_group_ready_o``
     -
     - bin groups of ``slp_hevc_enc``
   * - ``hevc_done_i``, ``hevc_err_i``
     - in
     - block done pulse and error event of ``slp_hevc_enc``
   * - ``hevc_checked_i``
     - in
     - pulse of ``slp_hevc_enc`` for a block that passed its record checks
   * - ``avc_resid_valid_o``, ``avc_resid_ready_i``
     -
     - residual request to ``slp_avc_enc``
   * - ``avc_rec_valid_o``, ``avc_rec_ready_i``
     -
     - record beat to ``slp_avc_enc``
   * - ``unit_o``, ``nbr_o``, ``avc_unit_valid_o``, ``avc_unit_ready_i``
     -
     - unit and its ``slp_avc_nbr_t`` flags to ``slp_avc_enc``
   * - ``avc_group_i``, ``avc_group_valid_i``, ``avc_group_ready_o``
     -
     - bin groups of ``slp_avc_enc``
   * - ``avc_done_i``, ``avc_err_i``
     - in
     - block done pulse and error event of ``slp_avc_enc``
   * - ``err_o``
     - out
     - stray item event (``slp_rdo_err_ev_t``)
   * - ``stall_o``
     - out
     - stall cause (``slp_rdo_stall_t``)
   * - ``idle_o``
     - out
     - nothing open, owed or in flight

Parameters ``QueueDepth`` (8) and ``WalkBlocks`` (8) set the source queue
depth and the number of blocks handed to a walk and not yet ended.

Known limits
------------

In an H.264 setup, a candidate that begins with a residual block waits for
the walk to end the blocks of the candidate before it, so its first walk
group follows after the walk's latency. The H.264 walk takes one block at a
time in any case. A walk error that meets blocks of an earlier candidate in
the H.265 walk holds the request stream until those blocks have issued their
groups. A port error that aborts the walk holds it until the pending blocks
of its own candidate are checked.

Verification
------------

The unit testbench (``make unit-rdo_port``) runs the port with both walks
and behavioural stand-ins for the memory unit, the store's claims and the
pick unit, with random backpressure on every stream. It computes the
expected marks, commands, stray events and each candidate's bins from the
items. The bins of residual blocks come from the reference model's walks,
with the H.264 neighbor and own flags of each unit loaded into the model.
It covers strays and missing items of every kind, the candidate limit,
every candidate error of the port and of the walks, setups with each field
error, misaligned setups and saves, and decisions with the tables or the
base invalid. In an H.265 setup, one phase opens each candidate with a block
while a block of the candidate before it is still in the walk, fails that
block with each walk error or with missing records, and ends blocks on the
significance flags of an empty sub-block 0. The candidate error phase
follows blocks that fail in the walk with a context range error, extra
records, a closure and a block with missing records, and an H.264 block that
fails its coefficient check with a field error. It checks that commands are issued only once every earlier
result was taken, that no group of a decision is costed before every
earlier committing decision is done, and that no group or mark is lost or
duplicated.
