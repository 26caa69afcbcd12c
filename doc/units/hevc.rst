H.265 residual walk
===================

``slp_hevc_dec`` and ``slp_hevc_enc`` code residual_coding of ITU-T H.265
(version 1, without transform skip and the range extensions) for transform
blocks of 4x4 to 32x32, one residual request at a time and in request order.
Both follow the syntax of section 7.3.8.11 with the binarizations of 9.3.3
and the ctxInc rules of 9.3.4.2. Scan tables, context indices and the parser
of coeff_abs_level_remaining are in the package ``slp_hevc_pkg``, which both
walks share.

Context indices
---------------

Contexts are indices in the packed H.265 map of ``slp_pkg``. Chroma means
``c_idx`` 1 or 2.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Element
     - Context index
   * - last_sig_coeff_x_prefix, last_sig_coeff_y_prefix
     - ``HevcLastX`` or ``HevcLastY`` + offset + (bin >> shift); luma offset
       3 (log2 size - 2) + ((log2 size - 1) >> 2) and shift
       (log2 size + 1) >> 2; chroma offset 15 and shift log2 size - 2
   * - coded_sub_block_flag
     - ``HevcCsbf`` + min(right + below, 1), + 2 for chroma
   * - sig_coeff_flag
     - ``HevcSig`` + sigCtx, + 27 for chroma
   * - coeff_abs_level_greater1_flag
     - ``HevcGt1`` + 4 ctxSet + min(3, greater1Ctx), + 16 for chroma
   * - coeff_abs_level_greater2_flag
     - ``HevcGt2`` + ctxSet, + 4 for chroma

ctxSet is 2 for a luma sub-block other than sub-block 0 and 0 otherwise, plus
1 when the previous sub-block that coded greater1 flags had one equal to 1.
greater1Ctx starts at 1 in each sub-block, becomes 0 after a flag of 1 and
grows by one after a flag of 0. A scan index of 1 or 2 is followed for every
block size, so 16x16 and 32x32 blocks scan their sub-blocks horizontally or
vertically when asked to.

Decoder
-------

The decoder has a request side, a result side and a record stage. The request
side (``slp_hevc_dec_req``) forms one ``slp_bin_req_t`` per cycle. It keeps
what each outstanding request was in a two-entry queue and issues a request
only when at most one earlier request is still without its result, counting a
result that arrives in the same cycle as known. The one unknown result is
covered by ``cond``, ``sel`` and ``next``, so the engine gets a request every
cycle when its result latency is two cycles. The result side
(``slp_hevc_dec_res``) applies every result to the decoded state of the block,
and the record stage (``slp_hevc_dec_rec``) forms the coefficients.

The walk takes every result that arrives while it has a request outstanding as
its own. A request on offer stays unchanged until the engine takes it, even if
a result arrives meanwhile, because every request is valid for all outcomes of
the results it was formed without.

A result reaches the engine's context read in the cycle it arrives, because
the request of that cycle depends on it. To keep that path short, the request
side forms up to four candidate states from registers alone
(``slp_hevc_dec_candidate``): the state with the changes that need no result
(a decoded prefix, a last position, the end of a sub-block's remaining
levels), and up to three states that a result can pick. The candidates are the phase after the prefix, the two outcomes of an
alternative group, the end of the greater1 flags or of the sub-block, the
greater2 flag skipped, and the three outcomes of a remaining-level group. A
queued block starts in any candidate that leaves the walk idle, with the
contexts of its first request registered when its residual request was
taken. ``slp_hevc_dec_ctx`` gives the context indices of three candidates in
parallel, with the equalities that choose ``NextSame`` over ``NextIndex``.
One ``slp_hevc_dec_form`` per candidate forms its request from the candidate
state, its contexts and the counts that the results have shown, and the
result then only picks one of the four requests. The fourth candidate is a
bypass phase and needs no contexts, so its request is formed with the
contexts of the first.

The significance and coded_sub_block_flag contexts come from sub-block
tables: for one sub-block, the sixteen sig_coeff_flag contexts, whether each
equals the one below it, and the coded_sub_block_flag context. Tables are
registered every cycle for the current sub-block and the three that follow
it in decoding order, and for the sub-block of the last position, so a table
read in cycle *t* used the coded_sub_block_flag map of cycle *t* - 1. A flag
decoded in between cannot change a context that is read, because neighbor
flags are read in the cycle after one of them is decoded only where that
flag is 0 (the alternative group). An assertion compares every issued
request with contexts from the current map. Because the walk moves to the
next sub-block at most once a cycle, the registered tables always include
those of the current sub-block and the next two. A request that needs a
table not yet registered waits a cycle, which happens once per block, in the
cycle that the last position is registered.

A remaining-level group is parsed in two halves of two bins. With the issue,
the request side stores in the queue entry the parse state after the group's
first two bins, one for each of their four patterns. From these states it
forms the group's done mask in the next cycle, and the result side finishes
the group from the stored state that matches the result's first two bins,
while it takes the levels that end in the first two bins from its own state.
The commit table still goes out with the request. Assertions check that the
result side holds the state that the group was formed from, and that the two
halves give the state of the whole group. The state after a group of four
ones, which a continuation group starts from, is formed in closed form,
because at most one level can end in such a group.

A level range error of the record stage stops the record stage itself, so
the record stage takes a sub-block of the cycle of its own error and then
drops it. Other errors stop the record stage's input from the next cycle on,
or in the same cycle for a bad residual request. The result side never
closes a sub-block in the cycle of its own error.

Range hold
~~~~~~~~~~

A coefficient can leave the 16-bit range only through a remaining level
whose prefix ones u and Rice parameter r add up to 17 or more. With u + r at
most 16 the remaining level is at most 2^14 + 2^(r + 1) - 1, which is
16,415, so the coefficient is at most 16,418. With u + r of 17 the remaining
level is at least 2^14 + 2^(r + 1), which is 16,386. The result side flags
the sub-block from the result that brings the prefix of one of its levels to
that sum, and the flag goes with the sub-block into the record stage.

While the open sub-block is flagged, or a flagged sub-block has not yet
passed the range check of the record stage, the request side issues only
remaining-level groups, and these belong to the flagged sub-block. The first
request of the next sub-block or block waits until the check has passed, so
no bin after a sub-block with a level out of range is taken. The level range
error therefore comes before any error of a later sub-block or block, and
its error position ends with the last bin of its sub-block. An error in an
earlier bin of the same sub-block, such as a prefix of 18 ones or the end of
the data, comes first and the range is never checked. The flag is set at
least two groups before the flagged level can end, because its suffix has
at least 14 bins, so the request side sees it before it could issue a later
request. Streams without such levels are not slowed. Assertions check that
only remaining-level groups are offered while the flag holds, that no
sub-block closes while a flagged one waits for its check, and that a level
out of range lies in a flagged sub-block.

.. list-table:: Decoder requests
   :header-rows: 1
   :widths: 24 76

   * - Syntax
     - Requests
   * - last position prefixes
     - TR bins two per request, bin 2k with ``next[v=1]`` to bin 2k+1; the
       first group ``CondAlways`` and later groups ``CondOnes``. Groups stop
       once a result shows the end of the prefix, so at most one dropped
       group follows each prefix. The y prefix starts after the x prefix has
       ended or reached cMax.
   * - last position suffixes
     - after both prefix values are decoded, x then y suffix bits in bypass
       groups of up to four that commit every bin
   * - coded_sub_block_flag
     - one regular bin; the next request is the alternative group described
       below, issued before the flag is known
   * - alternative group
     - ``SelLast`` on the flag of sub-block *i*: 1 selects sig_coeff_flag 15
       and 14 of sub-block *i*, 0 selects coded_sub_block_flag of sub-block
       *i*-1 alone, or sig_coeff_flag 15 alone when *i*-1 is sub-block 0. A
       run of empty sub-blocks therefore costs one request each.
   * - sig_coeff_flag
     - pairs on the flags' own contexts (``NextSame`` when both share one).
       The pair (1, 0) of a sub-block with a decoded flag and no known 1 uses
       ``SelAny`` on the pair before it: the 0 at position 0 is inferred
       when every flag was 0. The last sub-block starts after the last
       position, sub-block 0 at 15, others at 13 after the alternative group.
   * - coeff_abs_level_greater1_flag
     - pairs. Group 0 uses greater1Ctx 1 and, for its second bin, 2 after a
       0 or 0 after a 1. Later groups use context 0 once a 1 is known, and
       otherwise ``SelAny`` between greater1Ctx 3 (then 3 or 0 for the
       second bin) and 0. When the last significance pair is still open,
       group 0 takes its second bin by ``SelAny`` (one flag known) or
       ``SelLast`` (none known, pair (1, 0) with inference).
   * - coeff_abs_level_greater2_flag
     - ``CondAlways`` when a greater1 flag of 1 is known, ``CondOnes`` when
       the open last greater1 group has a single bin, otherwise issued once
       the last group is known
   * - sign_coeff_flag
     - bypass groups of four that commit every bin; the hidden sign is not
       coded. The last group also carries the first remaining-level bins
       when their count is known.
   * - coeff_abs_level_remaining
     - bypass groups of four. The commit table parses the sixteen patterns
       from the decoded state across level boundaries and stops where the
       sub-block's last level ends, or after an 18th prefix one, so that
       the engine takes no bit behind a failing prefix. A ``CondOnes`` group
       follows each group from its all-ones state. When a result is neither
       all ones nor the end, the next group is formed from the decoded state
       one cycle later.

The remaining-level parser counts prefix ones u, then reads r suffix bits if
u is at most 3 and u - 3 + r bits otherwise. The level is (u << r) + suffix
or ((1 << (u - 3)) + 2) << r + suffix. The base levels of the remaining
values of a sub-block are 3 for the first greater1 flag of 1 when its
greater2 flag is 1, then 2 for the other greater1 flags of 1, then 1 for the
coefficients after the eighth. The Rice parameter starts at 0 in each
sub-block and grows by one, up to 4, after a level above 3 << r.

The next block's first request is issued in the cycle after the previous
block's last request, or in the cycle its last result shows the end when the
last request was a remaining-level group. A block completes on the result
side with the result that brings its sub-block 0 to an end.

Records
~~~~~~~

Each sub-block that holds a nonzero coefficient is written as two beats of
sixteen 16-bit coefficients in raster order of the 4x4 sub-block
(coefficient *n* in bits 16 *n* + 15 to 16 *n* of beat *n* / 8), in
decoding order, followed by the header beat with ``hdr`` set.

.. list-table:: Header fields written by the decoder
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``magic``, ``standard``, ``cbf``
     - 0xB, 1, 1
   * - ``tq_bypass``, ``c_idx``, ``scan_idx``, ``blk_tag``
     - from the residual request
   * - ``size_or_cat``
     - log2 size
   * - ``sb_count``
     - sub-blocks written
   * - ``bitmap``
     - bit ``ys * (size / 4) + xs`` of every sub-block written
   * - others
     - 0

The record stage takes a finished sub-block in four steps (remaining values
with the place of each in the list of remaining levels, levels by rank with
the hidden sign and the range check, positions in raster order, beats). The
hidden sign is negative when the sum of the sub-block's levels is odd. The
header beat waits until every request of the block, including dropped ones,
has its result. The request side issues only while the queue and the
record stage can hold three beats for every request that may still close a
sub-block.

The records of a block take 16 bytes plus 32 for each sub-block written.
The walk keeps the room that the done blocks of the job have left of
``job_cfg_i.record_len`` and judges each block against it when it ends: the
result side in the cycle of the result that completes sub-block 0, from
both outcomes of that sub-block compared on registers, and the record stage
after the range check when that sub-block is flagged. A block that does not
fit raises ``ErrRecordOverflow`` in place of its done, before any bin of a
later block can fail, and its last sub-block is not written. The record
writer applies the same rule, so every done block fits there.

``done_valid_o`` pulses, with ``done_cbf_o`` 1 and ``done_sb_count_o``, once
no error of the block can follow: in the cycle after the result that
completes the block's sub-block 0, or, when that sub-block is flagged (see
Range hold), in the cycle after it passes the range check. It is not raised
in a cycle of ``abort_i`` or after the walk's own error. No request of the
block is on offer by then, because an offered request is taken when the
engine decodes the group before it, but a dropped request may still wait for
its result. The port counts the block at the pulse and answers it once its
header has passed the record writer's capacity check.

An abort drops the record stage's entries of a block whose done has not
pulsed. The entries of blocks whose done has pulsed stay, leave the record
stage in order and enter the output queue, so the records of every block
that the port waits to answer are complete. Their headers no longer wait for
results, because the abort forgets the requests in flight, and they cannot
fail the range check, because a flagged sub-block has passed it before its
block's done. Sub-block beats of the open block that entered the output
queue before the abort are written as well, without a header, as the
interface specification allows. ``idle_o`` stays low until the output queue
is empty.

Stall causes
~~~~~~~~~~~~

The request side is idle when more than one result is outstanding, and in
these cases:

* the last position, for one cycle after each prefix and until a cycle after
  the decoded last position is registered, when its sub-block's contexts
  are registered;
* the first remaining-level group of a sub-block with few signs, until the
  greater2 result is registered;
* a remaining-level group whose result is neither all ones nor the end: the
  dropped ``CondOnes`` group and one cycle for the decoded state;
* the greater2 flag, when the last greater1 group of a sub-block without a
  known 1 has two bins;
* record backpressure, when the output queue fills;
* the first request of a later sub-block or block, while a flagged
  sub-block waits for its range check.

Errors
~~~~~~

The first error raises ``err_o`` for one cycle. The walk then issues no new
request and writes no further record until ``abort_i``. The errors of the
result side come in the cycle of the failing result, which is the cycle in
which the engine takes the failing bins, and ``err_take_o`` is high with
them. A level range error comes from the record stage once its sub-block is
complete and leaves ``err_take_o`` low. No later bin has been taken by then
(see Range hold).

.. list-table:: Decoder errors
   :header-rows: 1
   :widths: 22 78

   * - Code
     - Condition
   * - ``ErrEgkPrefix``
     - an 18th prefix one of coeff_abs_level_remaining; 17 ones with Rice
       parameter 0 is the longest prefix of a legal level
   * - ``ErrLevelRange``
     - a coefficient above 32767 or below -32768, after the hidden sign; the
       sub-block holding it is not written
   * - ``ErrRecordOverflow``
     - the records of a block exceed the room left of the record capacity
       when the block ends; its last sub-block is not written
   * - ``ErrLastPos``
     - a last position outside the block. The TR prefix is bounded by cMax
       and the largest prefix with its suffix reaches size - 1 exactly, so a
       bitstream cannot cause it. The check guards the walk.
   * - ``ErrRequest``
     - a residual request with ``log2_size`` outside 2 to 5, ``c_idx`` 3 or
       ``scan_idx`` 3; the handshake completes and the request is dropped

Encoder
-------

The encoder reads the block's record packet from ``rin_i``: the header beat,
then two beats for each listed sub-block. It codes from the sub-block of the
last position down to sub-block 0. A listed sub-block is coded from its
beats, an unlisted one with its coded_sub_block_flag of 0, and an unlisted
sub-block 0 with sixteen significance flags of 0. Two unlisted sub-blocks
other than sub-block 0 are taken in one step.

The walk has three units in a row: the record reader, the preparation stage
and the emit stage. The record reader (``slp_hevc_enc_read``) takes the
residual requests in order, holds the next one while it reads a block, and
forms one item per step. It reads a block in four states:

.. list-table:: Record reader states
   :header-rows: 1
   :widths: 20 80

   * - State
     - Cycle
   * - ``ReadIdle``
     - the held residual request becomes the block's request
   * - ``ReadHeader``
     - the header beat is taken once the queue of sub-block counts has room.
       The field checks and the number of set bits in each byte of the
       bitmap are registered with ``sb_count`` and the bitmap.
   * - ``ReadCheck``
     - the eight byte counts are added and compared with ``sb_count``, the
       header error is raised, and the bitmap is put into scan order with
       its last listed sub-block. A good header's ``sb_count`` enters the
       queue of sub-block counts.
   * - ``ReadWalk``
     - one item per step from the last listed sub-block down to sub-block 0.
       A listed sub-block's first beat is held until its second beat
       arrives, and the item is formed in the cycle the second beat is taken.

The bitmap is counted in bytes that are registered before their sum,
because the equivalence proof of the routed netlist does not end on a 64-bit
count and compare in one cycle. The scan ordering needs the second cycle in
any case, so the split adds no cycle to a block. A header error is found in
the cycle after the header beat is taken, before any item of its block is
formed. The reader also holds the walk's halt: its own first error, an
error of the preparation stage, or a beat with ``err`` stops the reader
until ``abort_i`` or ``job_start_i``. The queue of sub-block counts holds
four blocks and is answered in order with ``done_valid_o``.

Items pass a preparation stage of two cycles (``slp_hevc_enc_prep``: scan
order, ranks, flags, signs, remaining levels, last position and the record
checks), then ``slp_hevc_enc_emit``. There a walker writes the item's
regular bins with their contexts, two per cycle, into an eight-entry queue,
and a builder writes the item's bypass strings (last position suffixes,
signs, then two remaining levels per cycle) into a 96-bit buffer. The
builder is three stages: it picks the next step of an item (a suffix, the
signs, or the next two remaining levels with their Rice parameters), the
second stage binarizes the levels, and the third joins the step's strings to
the buffer once both fit and, at the end of a segment, the segment queue has
room. The walker registers the bin counts of each syntax element and the
neighbor flags of an item when it takes the item, and the record reader
marks the nonzero coefficients of a sub-block as it forms the item. Each
request carries two regular bins, or one where a bypass string follows, or
up to four bypass bins of one string. Regular bins pair across syntax
elements, across empty sub-blocks and across the end of a block, and bypass
bins run across signs and successive remaining levels. ``done_valid_o``
pulses in the cycle the engine takes the request that holds the block's last
bin, with ``done_cbf_o`` 1 and the header's ``sb_count``.

``checked_o`` pulses in the cycle the last item of a block leaves the flag
stage of the preparation stage with every check of the block passed, so no
error of that block can follow. It precedes the block's ``done_valid_o``.

Two parameters serve ``slp_rdo``, which charges every block to the candidate
it belongs to. With ``BlockGroups`` set, a regular pair never joins the last
bin of a block (a significance flag of an unlisted sub-block 0) to the first
bin of the next block. With ``DrainOnHalt`` set, an error is raised on
``err_o`` as soon as it is found, the halt stops the preparation stage as
well, and the emit stage goes on issuing the items that passed their checks.
The CABAC encoder leaves both cleared.

.. list-table:: Encoder input errors
   :header-rows: 1
   :widths: 22 78

   * - Code
     - Condition
   * - ``ErrRecordField``
     - a header whose magic is not 0xB, ``standard`` or ``cbf`` is not 1,
       ``tq_bypass``, ``size_or_cat``, ``c_idx``, ``scan_idx`` or
       ``blk_tag`` differs from the request, ``sb_count`` is 0 or differs
       from the bitmap's count, or whose bitmap has a bit outside the block;
       a beat with ``count`` other than 16 or ``lo`` other than 0
   * - ``ErrRecordEmpty``
     - a listed sub-block whose sixteen coefficients are 0
   * - ``ErrSignParity``
     - a sub-block in which sign hiding applies whose first coefficient in
       scan order has a sign that differs from the parity of its levels
   * - ``ErrRecordUnderrun``
     - a beat needed after the beat with ``last``, or a final beat without
       data

Reserved header fields and ``blk_idx`` are not checked. A beat with ``err``
set is not taken, because the job has already been charged with the bus
error and its abort follows.

The record reader runs ahead of the block whose bins are issued, so an error
is usually found while earlier blocks are still in the later stages. Without
``DrainOnHalt`` the walk holds the error and raises it on ``err_o`` once
every item formed before it has been issued, so the blocks ahead of the
failing one are done before the abort arrives. Until then the reader forms
no item, while the preparation and emit stages go on with the items they
hold. Bins of sub-blocks of the failing block before the bad one may
therefore be issued, but its last bin never is. The reader may also have
taken record beats of later blocks, which completion word 3 counts. A check
of the preparation stage that fails in this time concerns an earlier item
and replaces the reader's error, except a sign parity error in the same
block, because the sign parity of a block is judged after all of its records
have been read.

Abort and reset
---------------

``abort_i`` and ``job_start_i`` clear both walks: requests in flight are
forgotten, the decoder drops the records of the block that is not done (see
Records), and the error of the job is cleared. Results that arrive without an outstanding request are ignored.
After an abort the encoder takes no further record beat and raises
``idle_o`` without waiting for the rest of the packet, which the packet gate
of ``slp_job`` drops. Sign
hiding comes from ``job_cfg_i.sign_hiding`` and applies when
``tq_bypass`` is 0 and the first and last significant scan positions of a
sub-block are more than three apart.

Verification
------------

The unit test ``dv/unit/hevc`` runs both walks against a behavioral
residual_coding written in the testbench from the standard's text. It gives
the bins of each block with their contexts, and the record beats. The
decoder is served those bins by a behavioral engine with random result
latency (two to five cycles) and backpressure, which applies ``cond``,
``sel``, ``next`` and the commit tables, fills bypass bins beyond the
syntax with random values, checks every context and flags ``NextIndex`` on
the first bin's own context. Records and done responses are compared with
the blocks. The encoder's requests are compared bin by bin, with random
record gaps and engine backpressure. The test fails unless every candidate
that a result can pick on the decoder's request side was picked at least
once.

Random blocks cover every size, component and scan, with and without sign
hiding and transquant bypass. Directed blocks cover a 32x32 block with the
last coefficient at the final scan position in every scan, the longest legal
escape (32767 and -32768 coded with 17 prefix ones), sign hiding with first
and last positions 3 and 4 apart with both parities, a full 4x4 block, a
lone DC, an inferred DC and an empty sub-block 0. Error jobs cover an 18-one
prefix, levels of 32769, 32768 and -32769, a bad request, and on the encoder
a wrong tag, a wrong ``sb_count``, an empty listed sub-block, an underrun, a
sign parity violation and a bad magic. Encoder jobs with a bad magic, an
empty listed sub-block or an underrun in the last of two to five blocks must
raise the error only after every block ahead of it is done. Aborts and a
reset in mid-job are each followed by a clean job. After an abort the
records of every block whose done has pulsed must arrive complete, and no
header of a later block, also when the abort comes in the cycle after a done
pulse with the record output held back. Every block without a level above
16,385 must be done exactly one cycle after the result that completes it. In
the level range jobs, which put the bad level in a block before others, the
test checks that no bin after the bad sub-block was requested before the
error. Jobs with a record capacity that a block exceeds must raise
``ErrRecordOverflow`` in the cycle of that block's last result.

With a two-cycle result latency and no backpressure, on 16x16 and 32x32
luma blocks, the walks reach these rates (seed 1):

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Blocks
     - Decoder, bins per cycle
     - Encoder, bins per cycle
   * - sparse
     - 1.52
     - 1.93
   * - mixed
     - 1.71
     - 2.29
   * - dense
     - 1.79
     - 2.69

The decoder issues 0.85 to 0.93 requests per cycle on these blocks. The test
does not yet use the reference model package, and the rates above include no
memory or bit-window effects.
