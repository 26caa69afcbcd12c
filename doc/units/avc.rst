H.264 residual walk
===================

``slp_avc_dec`` and ``slp_avc_enc`` code residual_block_cabac of the
standard for block categories 0 to 4 (4:2:0, 4x4 transforms), one block at a
time in the order of the residual requests. Both hold an ``slp_avc_cbf``
instance, which follows the unit requests, keeps the coded_block_flags of the
current and the left macroblock and reads and writes the line buffer
``slp_nbr`` for the macroblock above. Scans, context offsets and the record
slot of each coefficient are in the package ``slp_avc_pkg``.

Context indices
---------------

Every context is the standard's ctxIdxOffset plus ctxBlockCatOffset plus
ctxIdxInc. Field pictures (``job_cfg_i.field_pic``) use the field scan and
the field offsets of significant_coeff_flag and last_significant_coeff_flag.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Element
     - ctxIdxOffset
     - ctxBlockCatOffset, categories 0 to 4
     - ctxIdxInc
   * - coded_block_flag
     - 85
     - 0, 4, 8, 12, 16
     - condTermFlagA + 2 condTermFlagB
   * - significant_coeff_flag
     - 105 frame, 277 field
     - 0, 15, 29, 44, 47
     - list index; chroma DC min(index, 2)
   * - last_significant_coeff_flag
     - 166 frame, 338 field
     - 0, 15, 29, 44, 47
     - as significant_coeff_flag
   * - coeff_abs_level_minus1
     - 227
     - 0, 10, 20, 30, 39
     - bin 0: 0 after a level above 1, else min(4, 1 + levels equal to 1);
       bins 1 to 13: 5 + min(4, levels above 1), min(3, ...) for chroma DC

The CABAC appendix of the Ghent thesis (table B.8) gives last flag ranges of
210 to 213 and 214 to 228 for categories 3 and 4. The walks use the
standard's offsets 44 and 47, so these ranges are 210 to 212 and 213 to 226
(frame).

coded_block_flag
----------------

A unit request closes the previous macroblock of the job. Its flags are
written to the line buffer at its column and become the left macroblock's
flags, and the line buffer is read at the new column when ``above_avail`` is
set. Residual requests are taken only after that read has returned. Flags
are stored as condTermFlagN sees them: all 1 for I_PCM, and a block flag only
when its transform block is available (not skipped, its coded_block_pattern
bit set, Intra 16x16 for the luma DC flag). An unavailable neighbor gives the
current macroblock's ``intra`` flag. Flags inside the current macroblock use
the same masks.

.. list-table:: Line buffer word
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Flag
   * - [3:0]
     - luma 4x4 blocks of the bottom row, left to right (blocks 10, 11, 14,
       15)
   * - [5:4], [7:6]
     - Cb and Cr AC blocks of the bottom row (blocks 2, 3)
   * - [8], [9], [10]
     - luma DC, Cb DC, Cr DC

Decoder
-------

The decoder issues each request as soon as its fields are known and records
what it was for in a queue of at most eight requests in flight. Results are
taken in order while that queue is not empty. The entry at the head is held
in a register in front of the queue's storage, because the result decoding
and the next request depend on it and the storage's read mux would otherwise
sit on the path into the context stage. A request whose fields depend
on a result is issued in the cycle that result arrives. Because a
significance request covers both outcomes of the request before it, the map
costs one cycle per list index at the engine's minimum latency, and a level
costs its prefix groups, one dropped group and the sign.

The walk state, the result decoding and the record output are in
``slp_avc_dec``. The engine request of each state, with its significance,
last and level contexts and its queue entry, is built by
``slp_avc_dec_req``, which has no state of its own. The queue of requests in
flight, with its head register and its registered occupancy flags, is
``slp_avc_dec_desc``. The walk states and the queue entry type are in
``slp_avc_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Step
     - Engine requests
   * - coded_block_flag
     - one regular bin, followed at once by the significance request of list
       index 0 with ``CondOnes``, which the engine drops when the flag is 0
   * - significance map
     - one request per list index, significant_coeff_flag with
       ``next[0][1]`` ``NextIndex`` to the last flag's context. From index 1
       on the request has ``SelLast`` and ``ctx_a[1]`` on bin 0 of the first
       level (ctxIdxInc 1), so it decodes that bin alone when the request
       before it ended the map. The request for index *i* is issued once the result of
       index *i* - 2 (of the flag, for index 1) has arrived. The last index of
       the list is never coded
   * - first level
     - after index last - 1 has been requested, bin 0 and bin 1 as a pair
       (``NextIndex``). When bin 0 came with a significance request instead,
       the prefix goes on with groups of two bins and ends with a group of
       one, so that it still covers 14 bins
   * - level prefix
     - bin 0 with ``NextIndex`` to the context of bins 1 to 13, then six
       ``CondOnes`` groups of two bins on that context (``NextSame``), issued
       back to back; groups after the end of the prefix are dropped
   * - EG0 suffix
     - bypass groups of 4, 4, 4 and 3 bins, all with ``CondOnes``, issued
       right after the last prefix group, each committing up to its first 0.
       They are dropped unless the prefix had 14 ones. Then the suffix bits
       and the sign follow in groups of up to four
   * - sign
     - one bypass bin when there is no suffix; the next coefficient's
       prefix is issued in the next cycle without waiting for it

A request on offer is kept until the engine takes it, so a continuation
group may be issued after its prefix has ended. A coefficient whose EG0
prefix has 14 ones may be out of range, which its sign decides, so the first
request of the next coefficient waits until the sign result is in. No such
request is on offer when the wait begins, because the suffix groups come
first. The level range error therefore comes before any error of a later
bin.

A block is done one cycle after its last result: ``done_valid_o`` with
``done_cbf_o`` and ``done_sb_count_o`` (0 or 1). In that cycle the walk
judges the block's records (16 bytes, or 48 with the flag) against the room
that the blocks before it have left of ``job_cfg_i.record_len``. A block
that does not fit raises ``ErrRecordOverflow`` instead of its done, so the
overflow comes before any bin of a later block. The record of a done block
follows on ``rec_o``: two coefficient beats when the flag is 1, then the
header beat with ``hdr`` set. The port answers the block only once the
header has passed the record writer's capacity check, and an abort lets the
beats drain. No walk pulses done in the cycle of its own ``err_o`` or
after it.
Coefficients are in raster order of the 4x4 block, coefficient ``n`` in bits
``16n+15:16n`` of the pair. AC categories leave slot 0 zero, and chroma DC
fills slots 0 to 3 in list order. The header holds magic 0xB, standard 0,
the flag, ``cat``, ``blk_idx``, ``c_idx`` and ``blk_tag`` of the request,
``sb_count`` and bitmap bit 0 equal to the flag, and zeros elsewhere. A new
block can be taken in the cycle the previous one is done, and its done waits
while the previous record is still being written.

.. list-table:: Decoder errors
   :header-rows: 1
   :widths: 20 80

   * - Code
     - Condition
   * - ``ErrEgkPrefix``
     - the fourth EG0 unary group commits three ones (15 ones in total)
   * - ``ErrLevelRange``
     - a level above 32767 or below -32768, found at its sign bin
   * - ``ErrLastPos``
     - never, since the significance map cannot pass the end of the list

The decoder walk raises its error in the cycle after the failing result and
then issues no new request. A request already on offer stays valid and
unchanged until the engine takes it or ``abort_i`` rises, as the bin request
handshake requires.

Encoder
-------

The encoder reads one header beat per residual request from ``rin_i``, then
two coefficient beats when the header's flag is 1, and checks them as listed
below. It then codes the block with one request per cycle: the flag, the
significance map two regular bins per request, each level's prefix two bins
per request, and its suffix and sign in bypass groups of up to four. The
coefficients are fetched in reverse list order and binarized in a two-stage
pipeline that runs ahead of the coding, so one level follows another without
an idle cycle. The pipeline starts with the flag request, and a map of a
single request leaves one idle cycle before the first level.
``done_valid_o`` is high in the cycle the engine takes the block's last
request.

.. list-table:: Encoder input errors
   :header-rows: 1
   :widths: 22 78

   * - Code
     - Condition
   * - ``ErrRecordField``
     - header with a magic other than 0xB, standard 1, or ``size_or_cat``,
       ``blk_idx``, ``c_idx`` or ``blk_tag`` other than the request's; a flag
       of 1 with bitmap or ``sb_count`` other than 1, or a flag of 0 with
       either other than 0; a nonzero slot 0 in categories 1 and 4 or a
       nonzero slot 4 to 15 in category 3
   * - ``ErrRecordEmpty``
     - a coded block with all sixteen coefficients zero
   * - ``ErrRecordUnderrun``
     - a beat needed after the beat with ``last``, or a final beat without
       data

The reserved header fields, ``scan_idx`` and ``tq_bypass`` are not checked.
A beat with ``err`` set is not taken, because the job has already been
charged with the bus error and its abort follows.

Abort
-----

On ``abort_i`` a walk stops issuing requests, forgets its requests in flight,
takes no further units or blocks until the next ``job_start_i``, and reports
at most one error per job. The decoder still writes the record of a block
whose done has pulsed, and ``idle_o`` stays low until it has. The encoder
takes no further record beat, because the packet gate of ``slp_job`` drops
the rest of the job's record packet, and raises ``idle_o`` without waiting
for it. A line buffer request already on offer is completed first.

Verification
------------

The unit test ``dv/unit/avc`` runs both walks with a line buffer and the
reference model. The model's generator builds H.264 jobs (pictures 1 to 120
macroblocks wide, slices from mid-row, skipped, I_PCM and Intra 16x16
macroblocks, frame and field), and the model's walk and coder give the bins
of every block with their contexts. The decoder is served those bins by a
behavioral engine that applies ``cond``, ``sel``, ``next`` and the commit
tables and checks every context. Its records are compared with the model's
blocks. The encoder's requests are compared bin by bin, and its input
carries header, empty, stray and truncated records. Directed jobs cover the
thesis's worked 4x4 example (section B.4.2, its bins and the context table
B.11), every category and list position in frame and field, levels of
-32768, 32768 and longer, and a reset in mid-job. Sixty further jobs end in
a level error while the engine refuses every request from the failing bins
to the abort, and the bench fails if a request is withdrawn before the abort
or if an error comes with a request of a later coefficient on offer. A
further directed job puts
the last coefficient at every list position of every category with levels of
1 to 3, 14 to 18, 29 to 31 and -32768, alone and with an escape at index 0,
so that a map ended by each request position is followed by every prefix
length. With random engine backpressure and latency the decoder codes 0.62
bins per busy cycle and the encoder 1.13 (``make unit-avc``).

At the top level the tests ``perf_avc_dec`` and ``perf_avc_enc`` run twelve
slices of two to six coded macroblocks (every luma and chroma block present,
most coefficients nonzero, levels of a low QP) with 100-cycle memory latency,
check every job exactly against the reference model and print the bins per
cycle. No throughput is specified for H.264, so they set no target.
