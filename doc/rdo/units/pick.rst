Pick unit
=========

``slp_rdo_pick`` turns each candidate's rate into its cost, keeps the best
candidate of the open decision, tells the store which overlays to merge and
clear, and sends the candidate and decision results. It takes marks from the
port in request order and rates from the cost engine, one rate for each
``MarkCandEnd``.

Cost stages
-----------

Every mark passes through five register stages in order, whether it carries
a rate or not, so decision begins and ends stay in step with the candidates
around them.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - take
     - The mark at the head of the queue is taken, together with its rate if
       it is a ``MarkCandEnd``. A ``MarkDecBegin`` loads λ, and every
       candidate takes the λ of its decision with it.
   * - partial
     - Each 12-bit half of λ is multiplied by each 16-bit half of R, giving
       four 28-bit partial products.
   * - product
     - The partial products of each half of R are added, giving λ times the
       low and the high half of R as two 40-bit products.
   * - scale
     - The high product is added to the low one shifted right by 16, and the
       sum is shifted right by 4 more. The sixteen bits dropped from the low
       product lie below bit 20 of λ·R and cannot carry into the result, so
       the stage yields floor(λ·R / 2^20) exactly, as 36 bits.
   * - cost
     - D is added, and J saturates at 2^32 − 1 if the sum does not fit in
       32 bits. ``saturated`` is set if J saturated or the cost engine
       reported R as saturated.

A single 24 x 16 multiplier stage misses the 3.0 ns cycle in ASAP7 by a few
tens of picoseconds, which is why λ is split as well.

A mark is taken only while the output queue has room for the result it
makes, counting the results already in the stages. The stages therefore
never stall, and a held result stream stops the unit at the mark queue.

Comparison and store commands
-----------------------------

The mark in the cost stage is resolved against the best candidate of the
decision. A ``MarkDecBegin`` records the tag and the commit flag and empties
the best. A ``MarkCandEnd`` of status ``RdoOk`` wins if there is no best yet
or its J is strictly lower, so a tie keeps the earlier candidate. A
candidate of any other status never wins. Its rate, cost and ``saturated``
are reported as 0.

The store command is registered and reaches the store in the cycle after
the comparison. The store applies the merge before the clears.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Resolution
     - Store command
   * - candidate wins, no earlier best
     - none (its overlay becomes the best)
   * - candidate wins over an earlier best
     - clear the earlier best's overlay
   * - candidate loses or is invalid
     - clear its own overlay
   * - decision end with a best, commit set and status ``RdoOk``
     - merge the best overlay, then clear it
   * - decision end with a best otherwise
     - clear the best overlay
   * - decision end without a best
     - none

``dec_done_o`` is high for one cycle, two cycles after a decision end is
resolved. By then its result is queued and its store command has been
applied at the previous clock edge.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Result
     - Fields
   * - candidate
     - tag of the decision, the candidate's index and status; rate, cost and
       ``saturated`` if the status is ``RdoOk``, 0 otherwise
   * - decision, with a best
     - the mark's status, the best candidate's index, rate, cost and
       ``saturated``; ``committed`` if commit is set and the status is
       ``RdoOk``
   * - decision, no best
     - ``RdoErrNoValid`` if the mark's status is ``RdoOk``, the mark's
       status otherwise; index, rate and cost 0

Results wait in a four-entry queue. The block's result stream carries the
memory unit's result whenever it is valid. A result of the pick unit leaves
only while ``mem_rsp_pending_i`` is low and no memory result is offered.
Because the port issues a setup or save only after every earlier result has
left the block, this keeps request order when later decisions run behind a
save. An error event goes to the registers for every own result that leaves
with a status other than ``RdoOk``, and ``cand_sent_o`` or ``dec_sent_o``
pulses with every own result that leaves.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Function
   * - ``mark_i``, ``mark_valid_i``, ``mark_ready_o``
     - in
     - marks of the port in request order, eight-entry queue
   * - ``rate_i``, ``rate_valid_i``, ``rate_ready_o``
     - in
     - R and its saturation flag, one per ``MarkCandEnd``; ready only while
       that mark heads the queue and its result has room
   * - ``store_cmd_o``, ``store_cmd_valid_o``
     - out
     - merge and clears, applied by the store at the clock edge
   * - ``dec_done_o``
     - out
     - a decision's result is queued and its store command applied
   * - ``mem_rsp_i``, ``mem_rsp_valid_i``, ``mem_rsp_ready_o``
     - in
     - setup and save results of the memory unit
   * - ``mem_rsp_pending_i``
     - in
     - a memory result is owed, so own results wait
   * - ``rsp_o``, ``rsp_valid_o``, ``rsp_ready_i``
     - out
     - the block's result stream
   * - ``err_o``
     - out
     - error event of a sent candidate or decision result
   * - ``cand_sent_o``, ``dec_sent_o``
     - out
     - one pulse per candidate or decision result sent
   * - ``idle_o``
     - out
     - no mark, stage, queued result, store command or best candidate held

Parameters ``MarkDepth`` (8) and ``OutDepth`` (4) set the two queues.

Checks
------

The unit asserts that results are reserved before they are made, that no
store command clears the best candidate it keeps, that a merge clears its
overlay, that a winner never shares the best's overlay, and that marks
arrive as a decision begin, candidates numbered from 0 and a decision end.
The testbench ``tb_rdo_pick`` runs random decisions against its own model of
the cost, the comparison and the store commands, with gaps on both inputs,
result backpressure, memory results between decisions and a reset in
mid-traffic.
