Arithmetic engines
==================

``slp_arith_dec`` and ``slp_arith_enc`` hold the binary arithmetic coder of
the two standards, the extended table rows and the bin counters. Both take
their LPS ranges and state transitions from the table image and hold no table
values. Context states are ``{valMPS, pStateIdx}`` (bit 6 is valMPS), as in
the image. The valMPS flip on an LPS at pStateIdx 0 is the standard's rule and
is built in.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``slp_arith_rows``
     - table load, extended rows (both variants)
   * - ``slp_arith_ctx_dec``
     - decoder context stage, successor rows, forwarding, context writes
   * - ``slp_arith_pair_dec``
     - decoder two-bin decision and renormalization
   * - ``slp_arith_bypass_dec``
     - decoder four bypass bins and commit select
   * - ``slp_arith_code_enc``
     - encoder range and low update, renormalization symbols
   * - ``slp_arith_out_enc``
     - encoder outstanding run, first-bit suppression, pack words

Extended rows
-------------

``tbl_load_i`` starts a load. The engine takes 24 beats of 16 bytes from lane
0 (beats 0 to 15 the LPS ranges, 16 to 19 transIdxMPS, 20 to 23 transIdxLPS)
and keeps one row per pStateIdx. Beats after the 24th are accepted and
ignored up to the one with ``last``. It then fills the successor ranges of
each row in 128 cycles, one lookup per cycle. ``tbl_busy_o`` is high from
``tbl_load_i`` until the build ends. ``tables_valid_o`` rises when the build
ends, and stays low after a load with an ``err`` beat or with ``last`` before
the 24th beat. A new ``tbl_load_i`` restarts the load. It must not arrive
while a job is in the engine.

.. list-table:: Row of state ``p`` (``slp_ext_row_t``, 108 bits)
   :header-rows: 1

   * - Field
     - Contents
   * - ``lps``
     - rangeTabLPS[p][0..3]
   * - ``lps_mps``
     - rangeTabLPS[transIdxMPS[p]][0..3]
   * - ``lps_lps``
     - rangeTabLPS[transIdxLPS[p]][0..3]
   * - ``next_mps``, ``next_lps``
     - transIdxMPS[p], transIdxLPS[p] (6 bits each)

Decoder pipeline
----------------

The context stage works in the cycle in which a request is accepted. It reads
``ctx_a[0]``, ``ctx_a[1]``, ``ctx_b[0]`` and ``ctx_b[1]`` on ``ctx_rd_o[0..3]``
(combinationally from ``req_i``), looks up the row of each state and loads the
decode stage registers. The decode stage decides the group in the next cycle
or later and registers the result, so a request accepted in cycle *t* has its
result in cycle *t* + 2 when the decode stage is free and the window holds
enough bits. One request
is accepted per cycle. ``req_ready_o`` is high while the decode stage is
empty or its group completes in that cycle.

The first bin's context is chosen at the end of the context stage by the
summary of the group that completes in that cycle, or of the last executed
group. Bin B is evaluated for both outcomes of bin A and selected. For a
second bin on bin A's own context (``NextSame``) the LPS ranges come from
``lps_mps`` or ``lps_lps`` of bin A's row, and one merged state is written on
``ctx_wr_o[0]``. A second bin on
another context is written on ``ctx_wr_o[1]``. Writes are presented in the
decode cycle and take effect at its clock edge.

The group in the decode stage may write a context that the request in the
context stage has just read. While the group decodes, the engine looks up the
rows of every state that its contexts can reach (for each outcome of bin A,
the state after bin A and both successors of the second bin's state), from
successor indices held in registers. The decisions then select among these
rows and the freshly read ones, so a context is forwarded between
consecutive groups, including two-bin groups on one context, without a
lookup after a decision and without a stall. The engine therefore has no
forwarding stall output.

Decoder bit window
------------------

``win_take_o`` is the number of bits that the decode stage consumed in the
previous cycle, from a register. The decode stage reads the window past those
bits, so the window shifts by a registered amount. ``win_bitpos_i`` is
corrected by the same count for raw alignment. A group issues when the window
holds the bits given below beyond the owed ones, or when ``win_final_i`` is
high. Otherwise it waits with ``stall_window_o`` high. ``stall_init_o`` is
high while the engine waits for its initial offset and while a raw group with
``raw_reinit`` is in the decode stage. The port turns both into the job's
stall cause.

.. list-table::
   :header-rows: 1

   * - Request
     - Bits needed to issue
     - Bits consumed
   * - regular
     - 16
     - the renormalization shifts of its bins
   * - bypass
     - ``count``
     - the committed bins
   * - terminate
     - 1
     - 0 or 1 for a bin of 0, none for a bin of 1
   * - raw
     - 7 + ``raw_count``, then 9 for the re-initialization
     - the alignment bits and ``raw_count``, then 9
   * - job start
     - 9
     - 9 into the offset

After a terminate bin of 1 the last bit read into the offset is the stop
bit, and the window owes no bits once the result is out.

Request details
---------------

These rules complete the decoder bin request contract.

* With ``SelNone`` the summary is 0, so ``next[0][v]`` applies.
* The summary and the ``CondOnes`` condition at job start are 0, so a
  ``CondOnes`` first request is dropped.
* A ``next`` value of 3 is not allowed.
* Bypass groups always decode four bins. Bins beyond ``count`` read as 0 in
  the pattern, bins beyond the commit read as 0 in the result.
* A terminate result has ``count`` 1. A raw result has ``count`` 0 and the
  bits in ``value``. After a raw request the summary is 0 and a following
  ``CondOnes`` request executes.
* A raw request with ``raw_reinit`` takes one more cycle. Its result follows
  the re-initialization.

Decoder errors
--------------

``ErrArithRange`` is reported when the range and offset registers fail 256
<= range <= 510 and offset < range. The check runs on the registers in the
cycle after each renormalization and after every initialization, so an
initial or re-initialized offset of 510 or 511 is reported in the cycle after
its 9 bits are taken (a raw request has its result by then). The check is off
after a terminate bin of 1 until the next initialization.
``ErrSliceUnderrun`` is reported when ``win_final_i`` is high and the
initialization or a group's committed bins need more bits than the window
holds. That request gets no result. The engine takes every bit left in the
window (``win_take_o`` in the cycle of ``err_o``), so that the window's byte
position covers the whole slice data. An error of a group therefore comes no
earlier than its result would: an underrun in the cycle of that result, a
range error in the cycle after it. The decoder walks rely on this to pulse a
block's done before an error of a later block's bins can reach the port.

``init_wait_o`` is high from the cycle after ``job_start_i``, and from the
cycle after a raw request with ``raw_reinit`` is accepted, until the cycle
after the new offset has passed the range check. After an initialization
that fails, by running out of bits or with an offset of 510 or 511, it stays
high until ``abort_i`` (it is still high in the cycle of ``abort_i``). The
port takes no request that it answers without the engine while it is high,
because such an error is charged to the next request. ``init_fail_o`` is high
while the engine holds after a failed initialization, so that the port can
tell that abort from others and leave the charged request out of its block
count.

With the standard's range and transition tables, a decision and its
renormalization keep the range within 256 to 510 and the offset below it.
``ErrArithRange`` is therefore raised only in the cycle after an
initialization or a re-initialization, while ``init_wait_o`` is high, and
never after a request whose result has been delivered. The assertion
``range_error_at_init`` checks this.

``err_o`` pulses once. The engine then delivers no results and holds
``req_ready_o`` low until ``abort_i``. While ``abort_i`` is high the engine
empties, accepts requests and drops them without results. ``job_start_i``
takes precedence over ``abort_i``, and no request is accepted in the cycle of
``job_start_i``.

Counters and idle
-----------------

``regular_bins_o``, ``bypass_bins_o`` and ``term_bins_o`` count committed bins
and clear on ``job_start_i``. Dropped requests and a request that fails count
nothing. ``idle_o`` is high when no group is held, no result or error is
pending, no window bits are owed and no initialization is waiting.
``job_start_i`` and ``tbl_load_i`` must come while ``idle_o`` is high.

Encoder pipeline
----------------

Requests enter a two-entry queue, so ``req_ready_o`` does not depend on the
packer. The context stage reads ``ctx[0]`` and ``ctx[1]`` of the queue head,
replaces a state that the group in the code stage writes in the same cycle by
its new value, and looks up the rows. The code stage updates range and low,
writes the contexts and passes renormalization symbols to the output stage.
Two regular bins on one context chain through ``lps_mps`` or ``lps_lps`` of
the first bin's row and write one state. Each request takes one cycle unless
the output stage stalls. ``req_ready_o`` is low in reset, in the first cycle
after it and in the cycle of ``job_start_i``. While ``abort_i`` is high,
requests are accepted and dropped as in the decoder.

Each renormalization step is a symbol: resolved 0, resolved 1 or outstanding.
Four bypass bins are coded at once from the partial sums low * 2^i + range *
(first i bins), so the steps need no serial adds. A terminate bin of 1 codes
the flush: seven steps, the PutBit of bit 9, then bits 8 and a 1 (the stop
bit) as written bits.

Encoder output
--------------

The output stage keeps the outstanding count, 35 bits wide (the largest
capacity of a descriptor in bits). The count is split into whole 64-bit words
and the bits below a word. A request moves the word count by at most one, and
the next count then needs no adder wider than 7 bits. A resolved symbol puts
out its value and then its inverse once for each outstanding step before it
(the standards' PutBit). The first resolved bit of the job and after each
re-initialization is suppressed. One ``slp_pack_t`` word carries a request's
resolved bits with the run it resolves. A word is sent only when it holds bits
or flags.

.. list-table::
   :header-rows: 1

   * - Case
     - Words
   * - run plus new bits up to 64
     - one word, no stall
   * - longer run
     - 64-bit words of the run, one per cycle with ``stall_run_o`` high, then
       the rest
   * - raw request with ``raw_align``
     - an empty word with ``align``, then the raw bits
   * - terminate bin of 1, ``TermEndOfSlice`` or ``TermMustEnd``
     - the flush with ``align`` and ``last``
   * - terminate bin of 1, ``TermPcm``
     - the flush, without flags

``stall_window_o`` is high while the queue is full or the code stage waits
for the output stage. The queue fills only while the code stage waits, so the
cycle after such a wait still counts.

Regular bins are ``value[0]`` and ``value[1]``, bypass bin ``j`` is
``value[j]``, and raw bits run from ``value[count-1]``. A raw request with
``raw_reinit`` resets range, low and the first-bit flag after its bits. The
encoder reports no errors. Its counters and ``idle_o`` follow the decoder.

Timing
------

Synthesis at the ASAP7 slow corner (RVT libraries), inputs and outputs 300 ps
from the clock. At 3.0 ns the synthesis trades the spare time for area, so
its estimate meets the clock by a few picoseconds while the guess for a speed
build leaves more than a nanosecond.

.. list-table::
   :header-rows: 1

   * - Build
     - Clock
     - Cells
     - Area
     - Layout estimate
     - Speed build guess
   * - ``slp_arith_dec``
     - 3.0 ns
     - 43,262
     - 6,150 um2
     - met
     - 1,371 ps to spare
   * - ``slp_arith_enc``
     - 3.0 ns
     - 32,981
     - 4,769 um2
     - met
     - 1,641 ps to spare
   * - ``slp_arith_dec`` with ``slp_ctx``
     - 2.4 ns
     - 77,962
     - 10,941 um2
     - latest path 2.25 ns
     -

In the decoder the latest path runs from ``range_q`` through both decisions
and the forwarding select into the context stage registers of
``slp_arith_ctx_dec``. In the encoder it runs from ``range_q`` through both
bins of the code stage into the symbol registers of ``slp_arith_out_enc``.
The extended rows are 6,912 of the decoder's 7,387 registers. With wires
estimated from the area and no repair, the 3.0 ns builds show -50 ps
(decoder) and -73 ps (encoder) on the same paths.

Cover properties
----------------

Each cover is written with ``SLP_COVER``. The simulator prints its hit count
at the end of every run (``cover <instance>.<name> hits <n>``). Verilator
keeps covers only in the runs of ``make coverage`` and records them in its
coverage data.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Name
     - Module
     - Event
   * - ``cover_next_same``
     - ``slp_arith_ctx_dec``
     - a group commits a second bin on the first bin's context
   * - ``cover_forward_one_ctx``
     - ``slp_arith_ctx_dec``
     - a request loads the first context of the group that commits in the
       same cycle, so the new state is forwarded
   * - ``cover_window_empty_wait``
     - ``slp_arith_dec``
     - a group waits for bits while the window holds none beyond those
       already taken
   * - ``cover_same_pair``
     - ``slp_arith_enc``
     - a regular pair on one context is coded
   * - ``cover_forward_one_ctx``
     - ``slp_arith_enc``
     - the queue head reads the first context of the group being coded
   * - ``cover_run_past_word``
     - ``slp_arith_out_enc``
     - the outstanding count exceeds one 64-bit word
   * - ``cover_carry_long_run``
     - ``slp_arith_out_enc``
     - a resolved 1 (a carry) ends a run longer than one word

``make unit-arith`` reaches all seven. Every top-level test of the simulator
list reaches the four covers of the context stages except
``long_outstanding``, which reaches the two of the output stage instead. No
top-level test empties the window under a waiting group.

The two write ports never name one context in one cycle. The formal job
``arith_wr`` proves it for both engines (see the formal verification
document), and ``one_write_per_context`` asserts it in every simulation.

Verification
------------

``dv/unit/arith`` runs both engines with fixed seeds (top ``tb_arith``).

The decoder bench codes random request streams with a behavioral encoder over
a behavioral context store and bit window. The streams use every request
field, ``CondOnes`` drops, commit tables whose count depends only on the bins
up to the commit point, terminate bins, and raw bits with alignment and
re-initialization. A second bin on the first bin's own context is always
named ``NextSame``, because ``next_index_distinct`` asserts that a
``NextIndex`` never names it. A behavioral decoder derives the expected
results from the stream. Every result, the whole context store after every result, the final
window position and the counters are compared. Runs with a full window and
no gaps require one acceptance per cycle on same-context pairs and on hot
pools of two and three contexts. Cut streams, initial and re-initialized
offsets of 511, an abort and an engine reset in mid-job (with a table load in
the first cycle after the reset) check the error and recovery paths. A window
that refills one or two bits at a time runs empty under waiting groups. Every
refusal of a request must be explained by ``stall_window_o``,
``stall_init_o``, an abort or a range error in the next cycle, or the run
fails with a hazard stall. ``init_wait_o`` must be high whenever
``stall_init_o`` is, low with the result of every request that no
re-initialization follows, and high from the error of a failed
initialization until the abort, and ``init_fail_o`` must be high at an abort
exactly when an initialization failed.

The encoder bench compares every packed bit and every context write with the
behavioral encoder under packer backpressure, including outstanding runs of
about 700 bits, and repeats the abort and reset checks. Every refusal of a
watched request must come with ``stall_window_o``.
