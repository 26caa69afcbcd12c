Microarchitecture
=================

The engine is split into units that meet at the interfaces below. Types,
widths and field layouts are those of ``rtl/pkg/slp_pkg.sv``. Every
valid/ready pair transfers on a cycle where both are high, and a valid must
stay high with a stable payload until it is taken. Every unit except the
bus side of ``slp_job`` runs on the engine reset, which the pin reset and the
soft reset both assert.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Variant
     - Contents
   * - ``slp_core``
     - both
     - reset synchronizers, ``slp_job``, ``slp_err``, ``slp_ctx``,
       ``slp_nbr``, and the merge of the units' idle, wait and statistics
       outputs, shared by both top levels
   * - ``slp_job``
     - both
     - registers, descriptor ring, job sequencing, table load, AXI4 master
       with its read and write streams, packet gate, completion ring,
       interrupt, soft reset
   * - ``slp_err``
     - both
     - first error of the running job, abort, watchdog
   * - ``slp_ctx``
     - both
     - two context banks, swap, init load, copy-out of the active bank
   * - ``slp_bits_dec`` / ``slp_bits_enc``
     - dec / enc
     - emulation-prevention removal and bit window / bit packer and
       emulation-prevention insertion
   * - ``slp_arith_dec`` / ``slp_arith_enc``
     - dec / enc
     - arithmetic engine, extended table rows, bin counters
   * - ``slp_port_dec`` / ``slp_port_enc``
     - dec / enc
     - syntax port front end, residual queue, bin request mux
   * - ``slp_avc_dec`` / ``slp_avc_enc``
     - dec / enc
     - H.264 residual walk
   * - ``slp_hevc_dec`` / ``slp_hevc_enc``
     - dec / enc
     - H.265 residual walk
   * - ``slp_nbr``
     - both
     - H.264 neighbor line buffer on the single-port macro

Top level
---------

``slp_cabac_dec`` and ``slp_cabac_enc`` have the same ports. Each contains
``slp_core`` (``u_core``), its syntax port (``u_port``), engine
(``u_arith``), bit stream unit (``u_bits``) and the two walks (``u_avc`` and
``u_hevc``), connected by name. The only logic of a top level steers the job
stream by the standard of the running job. The decoder passes the records of
the walk of that standard to ``slp_core``, and the encoder offers the record
stream to that walk and returns its ready.

The units report to ``slp_core`` through these inputs:

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Sources and use
   * - ``unit_idle_i``
     - ``slp_unit_idle_t``
     - ``idle_o`` of the bit stream unit, engine, syntax port and walks. The
       engine is idle for the next job when every unit but the port is idle,
       the line buffer is idle and no context copy is running. The port's
       flag only ends the soft-reset drain.
   * - ``unit_err_i``
     - ``slp_err_ev_t`` per source, ``ErrSrcBits`` to ``ErrSrcHevc``
     - ``err_o`` of each unit, to ``slp_err``
   * - ``unit_err_take_i``
     - 1 bit per source, ``ErrSrcBits`` to ``ErrSrcHevc``
     - the event of that source comes in the cycle in which the window
       takes the bits of the failing step (``ev_take_i`` of ``slp_err``).
       The decoder sets it for the engine and for ``err_take_o`` of the
       H.265 walk, the encoder ties it low.
   * - ``stats_i``
     - ``slp_job_stats_t``
     - bin counters of the engine, block counter of the port and byte
       counter of the bit stream unit. The top level ties ``record_bytes``
       to zero, because ``slp_job`` counts record bytes itself.
   * - ``byte_pos_i``
     - 32 bits
     - ``byte_pos_o`` of ``slp_bits_dec``, or the byte counter of
       ``slp_bits_enc``
   * - ``syn_wait_i``, ``bits_starved_i``
     - 1 bit each
     - ``wait_o`` of the port and ``starved_o`` of ``slp_bits_dec`` (low in
       the encoder). A cycle with either high is a wait for the watchdog.

Each variant ties off the stream of ``slp_core`` that belongs to the other:
the decoder has no slice output (``sout_beat_i``, ``sout_valid_i``,
``overflow_i``) and the encoder no record output (``rec_beat_i``,
``rec_valid_i``). Their ready outputs are left open, and so are the
encoder's record header checks (``rec_hdr_done_o``, ``rec_hdr_fits_o``).

Job sequencing
--------------

``slp_job`` raises ``head_valid_o`` with ``head_tag_o`` when the head job of
the ring is ready to run: its descriptor passed its checks, its context bank
is complete in the idle bank, the tables are valid and ``eng_idle_i`` is high.
A job that fails before it runs (descriptor check, read error on its
descriptor, init states or first input data, or invalid tables) never
raises ``head_valid_o``. It completes with its error as soon as it is
the head, and the slice or record data already requested for it is dropped
by the packet gate.

The port holds a begin request until ``head_valid_o`` is high and then
compares tags. On a match it pulses ``begin_o``. ``slp_job`` answers with a
one-cycle ``job_start_o`` in the next cycle, and holds ``job_cfg_o`` and
``job_active_o`` until the job ends. On ``job_start_o`` the context banks
swap, the bit window starts on the job's slice packet, the engine
initializes, and every walk and the neighbor buffer clear their job state.
On a mismatch the port answers the begin with ``RspAborted`` and every
following request likewise until the next begin, and the head job is left
alone.

The port pulses ``job_end_o`` once when the running job is finished:

* decoder, after a terminate bin of kind ``TermEndOfSlice`` or
  ``TermMustEnd`` decodes 1 and the trailing check of ``slp_bits_dec``
  reports ``trail_done_o``;
* encoder, after the terminate bin of value 1 with kind end-of-slice or
  must-end, when ``slp_bits_enc`` reports ``done_o`` (flush, stop bit,
  alignment and the last byte beat sent);
* either, one cycle after ``abort_i`` rises while the job is active, once
  ``eng_idle_i`` is high.

``slp_err`` raises ``abort_o`` on the first error of the running job and
holds it until the next ``job_start_i``. Every unit stops its work for the
job on ``abort_i``, discards its queued work, and raises ``idle_o`` when
nothing of the job is left in it. The packet gate drops the rest of the
job's input packet, so no consumer waits for it, and ``slp_job`` cancels the
job's read commands on abort so that the rest arrives quickly.

After ``job_end_i``, ``slp_job`` waits for the B response of every data
write of the job, writes the completion record, advances the completion head
and raises the interrupt. The next job may start before that completion is
written.

Memory streams
--------------

Every memory stream is a sequence of packets, one per job, each ending in a
beat with ``last`` set. A ``slp_rd_beat_t`` beat carries ``count`` bytes
starting at byte lane ``lo``, in stream order (byte lane ``i`` is
``data[8*i+7:8*i]``). Only a final beat may carry zero bytes. ``err`` marks a
beat of a burst that returned an error response. The job that owns the
packet has been charged with the error, and the consumer treats the data as
undefined.

The job input stream (slice bytes in the decoder, records in the encoder)
passes a packet gate in ``slp_job`` before it reaches the engine as
``in_beat_o``, ``in_valid_o`` and ``in_ready_i``. The gate passes only the
running job's own packet, from the cycle after ``job_start_o``. It drops the
packet of a job that fails before it runs, and the rest of the running job's
packet from the first cycle of its abort or from its end. The stream
delivers packets in job order, so the consumers (``slp_bits_dec`` and the
encoder walks) never see another job's data and never empty a packet
themselves.

Bus buffers
-----------

Each stream of the AXI master has a buffer of its own, sized by the credit
that keeps its bursts going at 100 cycles of memory latency. Buffers over
4,096 bits are held in the ASAP7 register-file macros through
``slp_ram_2p``, which has one write port and one read port and gives read
data one cycle after the read. The wrapper uses ``fakeregfile_32x46`` for
up to 32 words and ``fakeregfile_128x64`` for up to 128, one macro per
column of 46 or 64 bits. A last column of up to a quarter of the macro
width stays in flops. Arrays of 4,096 bits or less stay in flops.

A read stream takes credit for a whole burst when the burst is loaded into
the AR register, and gets it back one beat at a time as beats leave its
buffer. A beat's credit is held for the AR register cycle, the memory
latency, the R input register, the buffer write and the output stage,
about 104 cycles at 100 cycles of latency, and the last beat of a burst 15
cycles longer. A stream whose consumer takes one beat per cycle therefore
needs about 120 beats of credit to keep the bus busy, and eight 16-beat
bursts need 128. ``RdSlice`` and ``RdRecord`` get 128 beats. ``RdTable``
feeds the initial states at eight per cycle, half a beat per cycle, into a
load that overlaps the running job, and keeps 32 beats (two bursts).
``RdDesc`` keeps two 4-beat descriptors.

A write burst is issued once its beats are buffered, and W sends them from
the next cycle on, so its buffer space is freed by W and not by the B
response. The memory latency does not size a write buffer. 32 beats let
one 16-beat burst fill while the one before it is sent. Write bursts in
flight are bounded by the trackers (eight on ``WrRecord`` and ``WrSlice``,
four on ``WrSnap``). The saved-set buffer holds exactly one set.

.. list-table::
   :header-rows: 1

   * - Stream
     - Beats
     - Bits per beat
     - Bits
     - Storage
   * - ``RdDesc``
     - 8
     - 129
     - 1,032
     - flops
   * - ``RdTable``
     - 32
     - 129
     - 4,128
     - 3 ``fakeregfile_32x46``
   * - ``RdSlice``, ``RdRecord``
     - 128
     - 129
     - 16,512
     - 2 ``fakeregfile_128x64`` and 128 bits of flops each
   * - ``WrRecord``
     - 32
     - 128
     - 4,096
     - flops
   * - ``WrSlice``
     - 32
     - 144
     - 4,608
     - 3 ``fakeregfile_32x46`` and 192 bits of flops
   * - ``WrCmpl``
     - 2
     - 128
     - 256
     - flops
   * - ``WrSnap``
     - 32
     - 128
     - 4,096
     - flops

A read beat carries its error flag beside the 128 data bits, and a slice
write beat its 16 strobes. A stream that a variant does not use gets no
macro and is removed in synthesis. The decoder holds the macros of
``RdTable`` and ``RdSlice`` (five), and the encoder those of ``RdTable``,
``RdRecord`` and ``WrSlice`` (eight).

Decoder bit window
------------------

``slp_bits_dec`` presents the next ``win_count_o`` bits of the job's slice
data, after emulation-prevention removal, in ``win_bits_o`` with the next bit
in bit 63. ``win_final_o`` is high when no more bits of the job will arrive,
so ``win_count_o`` bits are all that is left. In each cycle the engine
consumes ``win_take_i`` bits (0 to ``TakeMax``), which must not exceed
``win_count_o``, and the window shifts at the clock edge. ``win_bitpos_o`` is
the number of bits consumed since the start of the slice data, modulo 8. The
window refills by at least 14 bits per cycle whenever the packet has data.

``trail_check_i`` is pulsed by the port after an end-of-slice terminate bin
of 1. No bit is read after that bin, so the last bit that the engine took
from the window is the rbsp_stop_one_bit and the window position is the
first alignment bit. The window then checks that the stop bit is 1, that the
bits up to the next byte boundary are 0 and that every remaining byte of the
packet is 0x00 (cabac_zero_words after emulation-prevention removal), pulses
``trail_done_o``, and reports ``ErrTrailing`` before ``trail_done_o`` if the
check fails. The stop bit is kept as it leaves the window. Bit 0 of the
offset register is not the stop bit in general, because a bypass bin of 1 on
an odd range changes that bit after the stream bit has entered.

``byte_pos_o`` is the number of slice bytes (before removal, counting the
emulation-prevention bytes) that contain consumed bits. ``stream_bytes_o`` is
the number of slice bytes consumed from the packet. An engine read past the
end of the data (``win_take_i`` would exceed ``win_count_o`` with
``win_final_o`` high) is reported by the engine as ``ErrSliceUnderrun``.

Decoder bin requests
--------------------

The port drives one ``slp_bin_req_t`` per cycle into ``slp_arith_dec``. It
either forwards its own requests (syntax bins) or the request of the walk
that owns the current residual block. The engine answers every accepted
request with exactly one ``slp_bin_res_t``, in order. The result of a request
accepted in cycle *t* is valid at the earliest in cycle *t* + 2: the context
stage reads the states in cycle *t* from the request as presented, the decode
stage decides in *t* + 1 or later, and the result is registered. A request
accepted in *t* + 1 therefore sees at most one unresolved group before it,
the one accepted in *t*, and ``sel`` summarizes exactly that group. The
engine may hold ``req_ready_o`` low (window refill, forwarding hazard), and
the walk then keeps its request. A walk therefore issues each request without knowing the
result of the request before it. It expresses the dependency with the fields
below instead of waiting.

``kind``
  ``BinRegular`` (one or two regular bins), ``BinBypass`` (``count`` bypass
  bins, 1 to 4), ``BinTerminate`` (one terminate bin of kind ``term``) or
  ``BinRaw`` (``raw_count`` raw bits, 0 to 16, optionally after skipping to
  a byte boundary with ``raw_align``, optionally followed by a 9-bit engine
  re-initialization with ``raw_reinit``; used for I_PCM samples).

``cond``
  ``CondAlways``, or ``CondOnes``: the request is executed only if the
  previous request in stream order was executed, every bin it committed was
  1, and, for a bypass group, it committed all ``count`` bins. Otherwise it
  is dropped: its result has ``dropped`` set and ``count`` 0, and nothing of
  the engine changes. A walk uses this to continue a unary prefix before it
  knows that the prefix went on.

``sel`` and ``ctx_a``
  The first regular bin uses ``ctx_a[0]`` if ``sel`` is ``SelNone``.
  Otherwise it uses ``ctx_a[s]``, where the summary ``s`` of the previous
  executed group is its last committed bin (``SelLast``) or the OR of its
  committed bins (``SelAny``).

``next`` and ``ctx_b``
  After the first bin decodes to value ``v``, ``next[s][v]`` says what
  follows (with ``SelNone``, ``s`` is 0): ``NextNone`` ends the group after one bin, ``NextIndex`` decodes a
  second bin on ``ctx_b[v]``, and ``NextSame`` decodes a second bin on the
  first bin's own context, whose state has just been updated. The engine
  reads at most four states per request: ``ctx_a[0]``, ``ctx_a[1]``,
  ``ctx_b[0]`` and ``ctx_b[1]``. A ``NextIndex`` whose ``ctx_b[v]`` equals
  the first bin's context is not allowed (the walk uses ``NextSame``), and
  the engine asserts this.

``commit``
  For a bypass group, ``commit[p]`` gives how many of the ``count`` bins are
  committed when the decoded bins form pattern ``p`` (bit ``j`` of ``p`` is
  bin ``j``, bin 0 first; bins beyond ``count`` read as 0). The walk fills it
  from its registered state, so the engine needs no decision of its own. A
  commit of 0 or above ``count`` is not allowed.

``slp_bin_res_t``
  ``count`` bins were committed, bin ``j`` in ``value[j]``; for
  ``BinRaw`` the raw bits are in ``value``, first bit in the most significant
  of the ``raw_count`` bits; for ``BinTerminate`` ``value[0]`` is the bin.
  Only committed bins change the range, offset, window position and context
  states.

The architecture plan let a second bin name "the next context above the
first, up to a limit". That case is expressed here as ``NextIndex`` with the
index computed by the walk, and the next modes are chosen per summary, so
that the engine needs four state reads and no adder in front of its context
read.

The engine checks after every renormalization that the range lies in 256 to
510 and the offset is below the range, and reports ``ErrArithRange``
otherwise (also for an initial offset of 510 or 511). It reports
``ErrSliceUnderrun`` when a bin needs bits beyond the end of the data.

Encoder bin requests
--------------------

``slp_enc_bin_t`` carries values: ``BinRegular`` with ``count`` 1 or 2 on
``ctx[0]`` and ``ctx[1]`` (which may be equal, so that the second bin uses
the state updated by the first), ``BinBypass`` with ``count`` 1 to 4,
``BinTerminate`` with ``value[0]`` and kind ``term``, and ``BinRaw`` with
``count`` 1 to 16 raw bits (first bit in ``value[count-1]``). A terminate bin
of 1 of any kind flushes the engine (the standards' EncodeFlush, whose last
bit is the stop bit). For ``TermPcm`` the raw requests that follow are
aligned with ``raw_align`` and the last one re-initializes the engine with
``raw_reinit``. Bins go to ``slp_bits_enc`` as ``slp_pack_t`` words of up to
64 bits, first bit in ``data[63]``; ``align`` pads with zero bits to the next
byte boundary after the word, and ``last`` marks the job's final word.

Context store
-------------

``rd_i[k]`` reads the active bank combinationally (``rd_state_o[k]`` in the
same cycle). ``wr_i[0]`` and ``wr_i[1]`` write it at the clock edge, and
``wr_i[1]`` wins if both name one context. ``swap_i`` (``job_start``) makes
the idle bank active. The idle bank is filled by ``init_start_i`` followed by
32 beats of 16 states (8 states are written per cycle), from the table
image's block or from a saved set alike. ``idle_state_o`` says what the idle
bank holds.

Saved sets
----------

A snapshot runs from the port through the context store to a write stream
of ``slp_job``:

* The port carries out ``SynSnapshot``, and a ``TermEndOfSlice`` request
  with ``save_end`` whose bin is 1 (kind ``SnapDep``), once every earlier
  bin is committed. If the kind is not enabled in ``job_cfg``
  (``save_en``), it reports ``ErrSnapshotInvalid``. Otherwise it raises
  ``snap_valid_o`` with ``snap_kind_o`` until ``snap_ready_i``, then
  carries out no later request while ``snap_busy_i`` is high, and answers.
  The port may drop ``snap_valid_o`` before it is taken on ``abort_i`` or
  ``drain_i``, which is the one exception to the stable-valid rule. Its
  ``idle_o`` is low while a copy is busy.
* ``slp_ctx`` takes a copy (``snap_ready_o``) only when the snapshot write
  stream is free (``snap_room_i``: the previous set's W beats have all been
  sent and a command can be queued). It then reads the active bank 16
  states per cycle, one beat of the saved-set layout each, and hands the 32
  beats to the stream on consecutive cycles with ``last`` on the final one.
  ``snap_busy_o`` is high from the cycle after the copy is taken until the
  last beat is sent. A copy that has started always completes, so the
  stream never holds part of a set, and the engine is not idle while it
  runs.
* ``slp_job`` issues the write command (``WrSnap``: the save address of the
  kind, 512 bytes, the running job's slot) in the cycle the copy is taken.
  The stream writes each set as two 16-beat bursts with ID 11, and its B
  responses count toward the job's completion like every data write.
  ``snap_pending`` rises in the cycle the copy is taken and stays high
  while any set is buffered or has a burst without its B response. A burst
  retired by the bus timeout no longer counts.
* A job with ``INIT_SAVED`` is prepared like a table-image job, except that
  its 32 init beats come from the init address. ``slp_job`` issues that read
  once ``snap_pending`` is low and the running job, if any, has no enabled
  save address equal to the init address.

The copy takes 32 cycles plus the handshake, 36 cycles from the request
reaching the head of the port's queue to its response when the stream is
free.

Table load
----------

``tbl_load_i`` starts a load. ``slp_job`` then delivers the first 24 beats of
the header (the LPS range table and the two transition tables) as one
packet. The engine stores them and builds the extended rows before it raises
``tables_valid_o``. ``tbl_busy_o`` is high from ``tbl_load_i`` until the rows
are built. An error beat leaves ``tables_valid_o`` low.

Residual blocks and records
---------------------------

The port sends each residual request to the walk of the job's standard
through a queue. The walk pulses ``done_valid_o`` with the coded_block_flag
and the count of listed sub-blocks when the block's last bin is issued
(encoder), or when no error of the block can follow (decoder): in the cycle
after its last result, and in the H.265 walk after the range check of a
sub-block whose level may be out of range. The encoder's port answers the
request then. The decoder's port counts the block then and answers it once
the record writer has taken the block's header beat, the last of its beats,
and reported on ``rec_hdr_done_o`` and ``rec_hdr_fits_o`` of ``slp_core``
whether it fits the capacity. A walk can take the next request on the cycle
after its last request of a block, and does not wait for the record check.
A decoder walk writes the records of every block whose done it has pulsed
even after an abort, and drops only those of the block still open. It also
keeps the room that its done blocks have left of ``job_cfg.record_len`` and
raises ``ErrRecordOverflow`` in place of the done of a block that does not
fit, so the overflow precedes every bin of a later block.

An engine or walk error of a later bin reaches the port after the done of
the block before it. The engine reports a bin's error no earlier than the
cycle in which its result would arrive, which is after the last result of
every earlier block, and the H.265 walk holds back the bins after a
sub-block whose level may be out of range until its range check has passed.
The engine's range check cannot fail after a regular, bypass or terminate
group that starts from a valid state, whatever the table image holds,
because every LPS range is an 8-bit value below the range and the offset
stays below the range, so it fails only on an initial or re-initialized
offset.

The decoder walk writes a block as ``slp_rec_beat_t`` beats: the listed
sub-blocks, two beats each, then the header beat with ``hdr`` set. The
record writer in ``slp_job`` reserves the header slot at the block's first
beat, writes the sub-blocks behind it in bursts that end before the next
reserved slot, and writes the header as a one-beat burst.

The encoder walk reads the job's record packet: one header beat, then two
beats per listed sub-block.

H.264 units
-----------

The port forwards unit requests to ``slp_avc_*`` in order with the other
requests. The walk reads and writes the line buffer through
``slp_nbr_req_t``: a read of column ``col`` answers on ``rsp_valid_o`` with
the eleven flags of the macroblock above, and a write stores the flags of the
current macroblock. ``slp_nbr`` holds the pair of columns 2k and 2k+1 in one
word of the single-port macro. It reads a word once, keeps it in a register,
and writes it once when column 2k+1 is written or when a request names
another word or the job ends. A read of a word with a pending write is
served from the register.

Stall causes
------------

Each variant drives ``stall_cause`` (``slp_stall_t``), which has exactly one
bit high in every cycle in which ``job_active`` is high and none otherwise.
Where several causes hold in one cycle, the first of this list is the one
shown:

.. list-table::
   :header-rows: 1

   * - Bit
     - The cycle is counted here when
   * - ``issue``
     - the engine accepts a bin request (a group of one or more bins)
   * - ``window``
     - decoder: the engine holds a request because the bit window has too
       few bits; encoder: the engine holds a request because the packer
       cannot take its output
   * - ``forward``
     - the engine holds a request for a context hazard between groups
   * - ``memory``
     - a walk waits for record data (encoder) or for record write buffer
       room (decoder), or the port waits for the slice write buffer
   * - ``init``
     - the engine waits for initial states, its initial offset, a
       re-initialization after raw bits, or a snapshot copy
   * - ``walk``
     - a residual block is queued or being walked but no request is
       presented
   * - ``syntax``
     - no request is queued, or a response waits for the parser

So ``issue`` plus the six stall bits add up to the cycles of the job, which
the completion record reports in word 7.

Errors and statistics
---------------------

The port's ``wait_o`` is high in every cycle of a running job in which no
residual block is queued or being walked or a response is held by the
parser, and the window's ``starved_o`` and
the job unit's ``wait_mem_o`` mark memory waits. The watchdog counts the
other cycles. A bus timeout sets the sticky bus hang status at once, and the
job unit completes the job without waiting for the engine to become idle,
because the lost transaction never returns; later jobs still run until the host resets the engine.

Each unit reports ``slp_err_ev_t`` events for its own checks. The port and
the walks raise an error of a request only once every request ahead of it
has been carried out, so the abort that follows cuts no earlier request (the
H.265 encoder walk, which reads records ahead, holds its error until the
blocks ahead of the failing one are done). A unit request needs no engine,
so the port holds it in the reorder buffer until every entry ahead of it is
complete or held, and completes it ``RspAborted`` if one of those entries
was completed ``RspAborted``. It takes a unit only while ``init_wait`` of
``slp_arith_dec`` is low, because an initialization error is charged to the
next request. ``slp_err`` keeps the first error of the running job with
``byte_pos_i`` and the block count, and ``slp_job`` writes them into the
completion record. The bin
counters of the engine, the block counter of the port and the byte counter
of the window clear at ``job_start_i`` and are read by ``slp_job`` when the
job ends.

Soft reset
----------

While ``drain_o`` is high the port accepts no new request, answers every
accepted request not yet answered with ``RspAborted`` (a response already
presented keeps its payload), and raises ``idle_o`` when no response is owed.
Only the bus drain is timed against ``BUS_TIMEOUT``. ``slp_job`` stops issuing bursts, completes the W
data of issued bursts, takes every R and B, and asserts ``eng_rst_req_o``
once the bus and the port are idle. That reset reaches every unit and the
registers through the reset synchronizer. The drain may withdraw an initial-state
beat that ``slp_ctx`` has not taken, which is the one exception to the
stable-valid rule on that interface, because the engine reset follows.

Testbench probes
----------------

The top-level testbench binds checkers to these nets of both top levels, so
they keep their names: ``ctx_rd``, ``ctx_state``, ``ctx_wr``, ``job_start``,
``job_cfg``, ``job_active``, ``avc_done_valid``, ``hevc_done_valid``,
``eng_rst_n`` and ``stall_cause``.
