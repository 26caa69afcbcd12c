Cost engine and state store
===========================

``slp_rdo_cost`` costs one bin group per cycle. It reads the states of the
group's contexts through the group's overlay, adds the cost of each bin to the
candidate's rate R, and writes the advanced states back to the same overlay.
``slp_rdo_store`` holds the base set and the three overlays in flops, serves
the two reads and two writes of the cost engine in every cycle, and applies
the claims of the port, the clears and merges of the pick unit and the base
beats of the memory unit. The cost rows sit in ``slp_rdo_cost_rows`` inside
the cost engine.

Pipeline
--------

The cost engine has four stages and never stalls once a group is taken.
Cycle t is the cycle in which ``group_valid_i`` and ``group_ready_o`` are
both high.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Stage
     - Cycle
     - Work
   * - take
     - t
     - The read addresses of the group's regular bins go to the store. The
       group's contexts are compared with the writes of the two groups ahead
       of it.
   * - row
     - t+1
     - The store returns the states. A state that an earlier group of the
       candidate has written but the store did not yet show is replaced by
       that group's new state. The cost rows of both states are selected
       from the 64 rows.
   * - cost
     - t+2
     - The costs of the bins and the states after them are formed from the
       rows alone. The states are written to the store at the end of the
       cycle.
   * - sum
     - t+3
     - The group's cost is added to R. For the candidate's last group R is
       pushed into the rate queue and cleared.

``rate_o`` is valid from cycle t+4 of the last group at the earliest, so a
rate leaves only after every state write of its candidate has reached the
store. ``bins_o`` reports the bins of the group in the sum stage and is zero
in other cycles.

The rate queue holds four rates. A group is taken only while fewer than four
rates are owed, counting from the take of a last group to the handshake of
its rate, so the queue never overflows and the stages need no stall. Because
an overlay stays claimed until its rate has been compared, at most three
rates are owed in normal operation and ``group_ready_o`` is high in every
cycle from the second cycle after reset. ``idle_o`` is high when no group is
in the stages, no rate is owed and no candidate has been taken in part.

Costs and states
----------------

A cost row of pStateIdx σ holds the costs and successors of σ and the costs
and successors of both successors (``slp_rdo_cost_row_t``, 132 bits). The
first bin of a group takes its cost and next state from the entry of σ, with
the outcome chosen by the bin value and valMPS. valMPS is inverted on an LPS
at σ 0. On a pair of one context, the second bin uses the successor entry
that the first outcome selects, so the pair is costed and advanced without a
second row lookup, and one state is written (the state after both bins). On
a pair of two contexts, the second bin uses the row of its own state, and
two states are written.

A bypass group costs 4096 times its count. A terminate group costs the table
entry of its value. A group with ``has_bins`` low costs nothing, writes
nothing, and ends its candidate. The largest group cost is 2 · 65535, held in
17 bits. R saturates at 2^32 − 1, and ``saturated`` is set once the exact sum
exceeds that value. A sum of exactly 2^32 − 1 is not saturated.

Forwarding
----------

A group taken in cycle t sees the store as it stood before the edge that
ends cycle t. The writes of the group taken in t−1 (written at the end of
t+1) and of the group taken in t−2 (written at the end of t) are missing from
that read. In cycle t+1 the first of them is in the cost stage, and its new
states are selected directly from its write ports. The second is in the sum
stage, which keeps the states it wrote. The newer write wins where both match.

A match needs the same context, the same overlay and no last group between
the two groups, so the first group of a candidate never sees a state of the
candidate before it and reads the base or its own overlay. Under the claim
rules each of the two conditions would be enough alone, because an overlay
is cleared and claimed again only after its candidate's rate has left. A
fault in one of them is therefore hidden by the other, and no test at the
ports can tell them apart. Every write carries the overlay of its own group,
so a late write of a finished candidate stays in that candidate's overlay
after the roles have rotated.

Store timing
------------

Reads are registered. The address and overlay given in cycle t select the
overlay's state where its valid bit is set and the base state otherwise, and
the result is on ``rd_state_o`` in cycle t+1. The result is the state before
the writes and commands of cycle t. A read port holds its last result while
its ``valid`` is low.

Writes, commands, claims and base beats take effect at the clock edge that
ends their cycle. A write sets the state and the valid bit of one context of
its overlay. ``wr_i[1]`` wins when both ports name the same context of one
overlay, which the cost engine never does. A store command first copies
every valid state of ``merge_overlay`` into the base (if ``merge`` is set),
then clears the valid bits and claims of every overlay in ``clear``. A base
beat writes states 16·index to 16·index+15. ``base_rd_o`` is a combinational
read of the beat at ``base_rd_index_i``.

``claim_overlay_o`` is the lowest overlay that is not claimed, and
``claim_ready_o`` is high while there is one. A pulse on ``claim_i`` claims
it at the edge. A read of an overlay in the cycle of its claim is allowed and
sees the overlay clear. After reset no overlay is claimed and every valid bit
is clear. The state arrays and the base are not reset.

Cost rows
---------

``tbl_start_i`` makes the tables invalid and opens a load. Beats 16 to 40 of
the table image may arrive in any order, each with its index, and
``tbl_end_i`` may come with the last beat. If ``tbl_ok_i`` is set and all 25
beats have arrived, the rows are built in 128 cycles, one row and one
outcome per cycle, and ``tables_valid_o`` rises. Otherwise the tables stay
invalid. ``tbl_busy_o`` is high from the cycle after ``tbl_start_i`` until
the build ends or the load fails.

Ports of slp_rdo_cost
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and active-low asynchronous reset
   * - ``tbl_start_i``
     - in
     - start a table load; only while ``idle_o`` is high
   * - ``tbl_beat_i``, ``tbl_beat_valid_i``
     - in
     - one table beat (``slp_rdo_tbl_beat_t``), always taken
   * - ``tbl_end_i``, ``tbl_ok_i``
     - in
     - end of the load and whether the bus reported it good
   * - ``tables_valid_o``, ``tbl_busy_o``
     - out
     - rows built; load or build in progress
   * - ``group_i``, ``group_valid_i``, ``group_ready_o``
     - in, in, out
     - bin groups (``slp_rdo_group_t``); ``group_ready_o`` depends on
       registers only and is low in reset and in the first cycle after it
   * - ``rd_o[1:0]``
     - out
     - store reads (``slp_rdo_rd_t``) of the group being taken
   * - ``rd_state_i[1:0]``
     - in
     - store states, one cycle after the read
   * - ``wr_o[1:0]``
     - out
     - store writes (``slp_rdo_wr_t``) of the group in the cost stage
   * - ``rate_o``, ``rate_valid_o``, ``rate_ready_i``
     - out, out, in
     - one ``slp_rdo_rate_t`` per last group, in order
   * - ``bins_o``
     - out
     - bins costed in this cycle (``slp_rdo_bins_t``)
   * - ``idle_o``
     - out
     - nothing in the stages, no rate owed, no candidate open

Ports of slp_rdo_store
----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and active-low asynchronous reset
   * - ``rd_i[1:0]``, ``rd_state_o[1:0]``
     - in, out
     - registered reads through an overlay
   * - ``wr_i[1:0]``
     - in
     - writes to an overlay
   * - ``claim_ready_o``, ``claim_overlay_o``, ``claim_i``
     - out, out, in
     - lowest unclaimed overlay and its claim
   * - ``claimed_o[2:0]``
     - out
     - claimed overlays
   * - ``store_cmd_i``, ``store_cmd_valid_i``
     - in
     - merge and clears (``slp_rdo_store_cmd_t``)
   * - ``base_wr_i``, ``base_wr_valid_i``
     - in
     - one beat of 16 base states (``slp_rdo_base_beat_t``)
   * - ``base_rd_index_i``, ``base_rd_o``
     - in, out
     - combinational read of one beat of the base

Contracts
---------

The assertions of the two units check these rules of their neighbors:

* a group with bins is taken only while the tables are valid, a regular
  group has one or two bins, a bypass group 1 to 16, and no group is raw;
* every group of a candidate carries the same overlay, one of 0 to 2;
* a write goes only to a claimed overlay that is not cleared in the same
  cycle, and a read only to a claimed overlay or the one being claimed;
* a claim takes only an unclaimed overlay whose valid bits are clear, and
  every unclaimed overlay is clear;
* a merge names a claimed overlay while no other overlay is claimed, and
  meets no read, write or base beat in its cycle.

Verification
------------

``make unit-rdo_cost`` runs the cost engine and the store together against a
model in the testbench written from the rate rules of the interface
specification. It checks every rate, every state write (overlay, context,
state), every base beat through ``base_rd_o`` once every 32 cycles, the
claims, ``idle_o`` in every cycle and the bin counts. The stimulus loads
random table images (and two loads that must fail), costs every state and
outcome from the base and chained pairs of every state, runs a one-group
candidate followed in the next cycle by a candidate on the same context with
another overlay, inside a decision and across one that does not commit, and
then 1,500 random decisions with gaps, rate backpressure, merges, clears,
base loads and two resets in mid-stream. The first cycle after each reset
claims an overlay, presents a group and starts a table load. Three long
candidates check R at the saturation bound (2^32 − 4096, exactly 2^32 and
above). The test passes in the simulator and under Verilator. A run in the
simulator checks 4,638 rates and 172,108 state writes over 125,168 groups,
among them 2,950 forwards from the cost stage, 2,472 from the sum stage and
209 candidate boundaries on one context (21 of them across a decision).

Each unit was synthesized alone at 333 MHz (``make synth-unit
UNIT=slp_rdo_cost`` and ``UNIT=slp_rdo_store``), with 0.9 ns of input and
output delay on every port.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 12 18 20

   * - Unit
     - Cells
     - Registers
     - Area (µm²)
     - Worst setup slack
     - Layout estimate
   * - ``slp_rdo_cost``
     - 36,914
     - 9,001
     - 5,392
     - 593 ps
     - 479 ps
   * - ``slp_rdo_store``
     - 90,277
     - 15,889
     - 12,882
     - 461 ps
     - 369 ps

The worst path of the cost engine runs from the row build counter to the
rows. That of the store is the combinational beat read from
``base_rd_index_i`` to ``base_rd_o``, and its registered state reads keep
779 ps. Neither unit has been placed and routed.
