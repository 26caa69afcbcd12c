AXI4 master
===========

``slp_axi`` is the bus side of ``slp_job``. It turns the job sequencer's
stream commands into INCR bursts on one 128-bit AXI4 master and returns read
data as packets of ``slp_rd_beat_t`` beats. Every burst carries the job slot
of its command, so error responses and timeouts are charged to the job that
owns the data. Four read streams and four write streams share the master,
each with its own AXI ID, buffer and in-flight tracker, so a stream that
waits never holds up another.

Every burst is INCR with AxSIZE 4 (16 bytes), AxCACHE 0011 and AxPROT 000,
has at most 16 beats and never crosses a 4 KB boundary. At most eight read
bursts and eight write bursts are in flight. A read burst counts from the
cycle it is loaded into the AR register to its last R beat, a write burst
from the AW register to its B.

.. list-table:: Streams
   :header-rows: 1
   :widths: 16 8 12 14 14 36

   * - Stream
     - ID
     - Buffer (beats)
     - Longest burst
     - Bursts tracked
     - Use
   * - ``RdDesc``
     - 0
     - 8
     - 8
     - 4
     - descriptors
   * - ``RdTable``
     - 1
     - 32
     - 16
     - 4
     - table header and initial states
   * - ``RdSlice``
     - 2
     - 128
     - 16
     - 8
     - decoder slice bytes
   * - ``RdRecord``
     - 3
     - 128
     - 16
     - 8
     - encoder coefficient records
   * - ``WrRecord``
     - 8
     - 32
     - 16
     - 8
     - decoder coefficient records
   * - ``WrSlice``
     - 9
     - 32
     - 16
     - 8
     - encoder slice bytes
   * - ``WrCmpl``
     - 10
     - 2
     - 2
     - 1
     - completion records
   * - ``WrSnap``
     - 11
     - 32
     - 16
     - 4
     - saved context sets

The design is split into ``slp_axi_rd`` (one per read stream),
``slp_axi_wr_rec``, ``slp_axi_wr_slice``, ``slp_axi_wr_snap`` and
``slp_axi_wr_cmpl``. Every stream has an ``slp_axi_track`` (bursts in flight
with their slots and issue times). The record, slice and saved-set streams
place or pack their beats and hand closed bursts to one
``slp_axi_wr_issue`` each, which holds the burst queue (``slp_axi_queue``),
the data buffer, the count of beats owed to W and the tracker. ``slp_axi``
holds the AR and AW arbiters, the W engine, the R input register and the
idle and pending outputs. ``slp_axi_report`` holds the B input register and
the error, completion and timeout reports.

Data buffers are ``slp_axi_fifo`` instances. A buffer of up to 4,096 bits
is an ``slp_fifo`` in flops. A larger one keeps its entries in
``slp_ram_2p``, which maps them to the ASAP7 register-file macros, and reads
ahead into a two-entry output stage, so one entry can leave in every cycle.
An entry pushed into an empty buffer skips the RAM and is at the output in
the next cycle, as in a flop buffer, so every latency below holds for both
kinds. The count of a RAM buffer includes the entries in the RAM and in the
read in flight. An entry written to the RAM while a read is in flight
reaches the output stage only after its own read, so the output can be
empty for a cycle while the count is not zero. Sizes and macros are given
in the microarchitecture document (section "Bus buffers").

The parameters ``RdUsed`` and ``WrUsed`` (one bit per stream, all set by
default) mark the streams that a variant uses. ``slp_job`` clears
``RdSlice`` and ``WrRecord`` in the encoder and ``RdRecord`` and ``WrSlice``
in the decoder. An unused stream gets a two-entry flop buffer and no macro,
and synthesis removes it with the rest of the stream.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Function
   * - ``axi_*``
     - 
     - AXI4 master; RRESP and BRESP bit 0 are ignored, so EXOKAY counts as
       OKAY and DECERR as SLVERR
   * - ``rd_cmd_valid_i``, ``rd_cmd_ready_o``, ``rd_cmd_i``
     - in, out
     - one read command per stream: byte address, byte length, slot
   * - ``rd_cancel_i``, ``rd_cancel_slot_i``
     - in
     - cancel the commands of one slot on the streams whose bit is set
   * - ``rd_beat_o``, ``rd_valid_o``, ``rd_ready_i``
     - out, in
     - packet beats per stream
   * - ``wr_cmd_valid_i``, ``wr_cmd_ready_o``, ``wr_cmd_i``
     - in, out
     - one write command per stream
   * - ``rec_beat_i``, ``rec_valid_i``, ``rec_ready_o``, ``rec_end_i``
     - in, out
     - decoder record beats and the end-of-job pulse
   * - ``byte_beat_i``, ``byte_valid_i``, ``byte_ready_o``
     - in, out
     - encoder slice bytes
   * - ``cmpl_i``, ``cmpl_valid_i``, ``cmpl_ready_o``
     - in, out
     - completion record
   * - ``snap_beat_i``, ``snap_valid_i``, ``snap_ready_o``
     - in, out
     - saved-set beats, 32 per set, ``last`` on the final one
   * - ``snap_room_o``
     - out
     - the saved-set stream can take a command and a whole set
   * - ``snap_pending_o``
     - out
     - a saved-set command is offered or held, or a set is buffered or has
       a burst without its B
   * - ``cmpl_done_o``, ``cmpl_err_o``
     - out
     - one-cycle pulse at the completion's B, with its error
   * - ``rec_bytes_o``, ``rec_overflow_o``
     - out
     - record bytes placed for the current command, capacity exceeded
   * - ``rec_hdr_done_o``, ``rec_hdr_fits_o``
     - out
     - one-cycle pulse in the cycle after a header beat is taken, and
       whether it was placed
   * - ``wr_pending_o[15:0]``
     - out
     - slot ``k`` has write data buffered or a write burst without its B
   * - ``bus_err_o``
     - out
     - one-cycle error reports ``rd`` and ``wr``, each ``{valid, stream,
       slot}``
   * - ``drain_i``, ``idle_o``
     - in, out
     - bus drain, and nothing buffered or outstanding
   * - ``bus_timeout_i``, ``timeout_o``, ``timeout_slot_o``
     - in, out
     - transaction age limit (0 disables), one-cycle report with its slot

Read streams
------------

A stream accepts a command while it holds fewer than two, so the next job's
command waits beside the one being issued and its data follows the current
packet without a gap. On acceptance the command is converted to a beat
address and a beat count, ``(addr[3:0] + len + 15) / 16``.

The head command is cut into bursts of up to 16 beats (8 on ``RdDesc``),
ending early at a 4 KB boundary. The split is registered, so a stream
requests no burst in the cycle after its head command changes (a new head or
an issued burst). A burst is requested only when the stream's buffer has a
free entry for each of its beats, its burst list has room and its tracker is
not full. Credits are taken when the burst is loaded into the
AR register and returned as beats leave the buffer. ``RREADY`` is therefore
high in every cycle after reset, and R beats of any ID may interleave. The AR
arbiter is round robin over the requesting streams.

Each issued burst leaves a record in the stream's burst list, so the packet
is rebuilt from the records in issue order. A packet has one beat per beat
address from ``addr`` to ``addr + len - 1``. The first beat has ``lo`` equal
to ``addr[3:0]``, the others ``lo`` 0. The last beat ends at lane
``(addr + len - 1)[3:0]`` and carries ``last``. Every beat in between holds
16 bytes. A command of length 0 gives one beat with ``count`` 0 and ``last``
set. An empty beat has ``lo`` 0 and ``data`` 0.

``rd_cancel_i[s]`` marks every command of slot ``rd_cancel_slot_i`` held by
stream ``s``, including one accepted in the same cycle. A burst of a marked
command may still be issued in the cycle of the cancel, none later. Its
packet carries the data of the bursts already issued, followed by one empty
beat with ``last``. A marked command that had issued nothing gives a packet
of that empty beat alone. A command whose last burst was issued before the
cancel is not affected.

A read error response (RRESP[1] set) marks that beat with ``err``. The first
error beat of a burst also raises ``bus_err_o.rd`` with the stream index
and the burst's slot, once per burst.

Record write stream
-------------------

A ``WrRecord`` command sets the record buffer address (bits [3:0] are
ignored), the capacity in bytes and the slot, and clears ``rec_bytes_o`` and
``rec_overflow_o``. It takes effect at once, so ``slp_job`` gives it when the
job starts. ``rec_ready_o`` is low while no command has been given, while
``wr_cmd_valid_i[WrRecord]`` is high, while an end is being flushed, and
while the burst list or the buffer is full.

Beats are placed as follows, with ``pos`` the next free beat address.

* The first beat of a block reserves the header slot at ``pos``. A sub-block
  beat then goes to ``pos + 1``. A header beat (a block without sub-blocks)
  takes the slot itself.
* Later sub-block beats of the block go to the following addresses.
* The header beat goes to the reserved slot and ends the block.

Sub-block beats are collected into a run that closes at 16 beats, at the
last beat before a 4 KB boundary, at the block's header, at
``rec_end_i`` and when a new command arrives. A run therefore never contains
a header slot. A closed run and the header that closes it are written as two
bursts, the run first, and the header always as a one-beat burst.

A beat that does not fit the capacity (16 bytes, or 32 for the first
sub-block beat of a block) is dropped with every later beat of the command,
``rec_overflow_o`` rises and stays high until the next command, and the open
run is closed. ``rec_bytes_o`` counts the bytes placed, reserved slots
included, and never exceeds the capacity. It includes a beat taken in cycle
*n* from cycle *n* + 2.

A header beat taken in cycle *n* pulses ``rec_hdr_done_o`` in cycle
*n* + 1, with ``rec_hdr_fits_o`` high if the header was placed. Every beat
of a block is taken before its header, so the pulse closes the block's
capacity check, and the syntax port answers the block on it.

Slice write stream
------------------

A ``WrSlice`` command sets the start byte address (any alignment) and the
slot. Its length is not used. Each ``slp_byte_beat_t`` adds ``count`` bytes
(0 to 16) at the next byte address. Bytes are packed into 16-byte beats with
byte strobes, so the first and last beats of a packet may be partial. A beat
with ``last`` ends the packet and may carry no bytes. The command is busy
until its last beat is taken. A last beat that completes one memory beat and
starts another takes two cycles, and ``byte_ready_o`` is low in the second.
Packed beats are collected into bursts like record runs, closing at 16 beats,
at a 4 KB boundary and at the packet end. A packet without bytes writes
nothing.

Completion write stream
-----------------------

A ``WrCmpl`` command gives the address of a 32-byte completion record (bits
[4:0] are ignored) and the slot. ``cmpl_ready_o`` rises after the command is
held, and the record (``slp_cmpl_t`` bits [127:0] first) is written as one
two-beat burst. ``cmpl_done_o`` pulses with ``cmpl_err_o`` two cycles after
its B is taken. One completion is handled at a time, and the next command is
taken after that pulse.

Saved-set write stream
----------------------

A ``WrSnap`` command gives the 512-byte aligned address of a saved set, its
length (512) and the slot of the job that takes it. The context store
offers the command only in a cycle in which ``snap_room_o`` is high, and
then the 32 beats of the set on consecutive cycles from the next cycle on.
``snap_room_o`` is high while no command is held and the buffer of one set
is empty, that is once every W beat of the previous set has been sent. A
command offered with room is taken at once, and its beats are never
stalled. A command offered without room is taken once the previous command
has its last beat, and its beats then wait for buffer space.

Each half of the set (16 beats, 256 bytes) closes as one INCR burst with
ID 11 and every strobe set, the first at the command address and the
second 256 bytes above it. The 512-byte alignment keeps both inside a 4 KB
page. A B error charges the burst's slot through ``bus_err_o.wr`` with
stream 3, and ``wr_pending_o`` of the slot covers the held
command, the buffered beats and every burst without its B.

``snap_pending_o`` is combinational: it is high in the cycle a command is
offered, and it stays high while a command is held, a beat is buffered, a
burst waits for its AW or its W beats, or an issued burst has neither its B
nor a timeout report. A burst reported by the bus timeout no longer counts,
so a lost B response does not hold back a job that restores the set. It
still counts for ``idle_o`` and ``wr_pending_o``.

In a drain, issued bursts finish as described below, and a set of which no
burst was issued is discarded. A set with only its first burst issued
therefore writes its first 256 bytes only.

Write bursts
------------

A write burst is offered to the AW arbiter (round robin) only once all of
its data is in its stream's buffer. The W engine sends the data of the
bursts in AW order, from the cycle after each AW is loaded. It loads a beat
only when the buffer of the stream at the head of the order presents one,
so WVALID never waits on a producer, but can stay low for one cycle while a
counted beat is still read from a RAM buffer. B responses may come back in
any order between IDs. A B error (BRESP[1] set) raises ``bus_err_o.wr``
with the stream index and the burst's slot. ``BREADY`` is high in every
cycle after reset, like ``RREADY``.

``wr_pending_o[k]`` is high while slot ``k`` has bytes in a write buffer or
packer, a closed burst waiting for its AW, or a burst without its B. It is
registered, so it reflects a beat taken in cycle *n* from cycle *n* + 2 and
a B taken in cycle *n* from cycle *n* + 3. Slot ``SlotNone`` has no bit.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Earliest cycle
   * - read command accepted in cycle *n*, first ARVALID
     - *n* + 3
   * - R beat taken in cycle *n*, its ``rd_valid_o``
     - *n* + 3
   * - R error beat taken in cycle *n*, ``bus_err_o``
     - *n* + 2
   * - last write beat of a burst taken in cycle *n*, AWVALID
     - *n* + 2
   * - AWVALID in cycle *n*, first WVALID of the burst
     - *n* + 1
   * - B taken in cycle *n*, ``bus_err_o`` or ``cmpl_done_o``
     - *n* + 2

An R error report and a B error report that fall due in the same cycle
are given together on ``bus_err_o.rd`` and ``bus_err_o.wr``. Where both name
one slot, ``slp_job`` records the read error (``ErrAxiRead``), which is the
order in which they are listed.

Eight bursts in flight
----------------------

Eight read bursts and eight write bursts can be in flight on both
variants. The read limit is shared by the read streams, and the write limit
by the write streams. A single stream can reach it where its tracker holds
eight bursts, that is ``RdSlice``, ``RdRecord``, ``WrRecord`` and
``WrSlice``.

A read stream requests a burst only while its credit covers the burst, and
its credit is the free space of its buffer. ``RdSlice`` and ``RdRecord``
hold 128 beats, so with an empty buffer they can issue eight 16-beat bursts
whether or not the consumer takes beats. A stream issues at most one burst
every second cycle, so the eighth AR is loaded about 16 cycles after the
first, and the first burst completes 16 beats after its latency. Eight
reads are therefore in flight when all of these hold:

* the packet (slice bytes in the decoder, records in the encoder) has at
  least eight bursts left to issue, which a packet of 2,048 bytes or more
  has;
* the stream's buffer is empty when those bursts are requested, as it is
  at the first job after a reset or an idle period, or when the consumer
  keeps up with the memory;
* the read latency is at least 20 cycles, and ARREADY is high.

The decoder consumes slice bytes far slower than they arrive. After the
start of a long slice its buffer stays nearly full, and each new slice
burst goes out only once 16 beats have been consumed. The encoder's record
reads reach eight in the top-level tests ``random``, ``stalls`` and
``err_axi_read``.

A write burst is issued once all of its beats are buffered, and W sends
them from the next cycle on, so the buffer is freed by W, not by B. Eight
write bursts are in flight when eight bursts are issued before the first B
comes back:

* decoder: record runs close at 16 beats and at every block header, and
  each header is a burst of its own, so blocks of one or two sub-blocks
  give two bursts each. At 100 cycles of B latency the decoder can reach
  eight with such blocks (the top-level test ``stalls`` does). With 16x16
  and 32x32 blocks it needs B responses held until eight bursts are out,
  which a record packet of 2,048 bytes or more provides.
* encoder: slice bursts close at 16 beats (256 bytes), at a 4 KB boundary
  and at the end of each packet. The encoder writes far fewer than 2,048
  bytes in 100 cycles, so it reaches eight only when B responses of ID 9
  are held until eight are outstanding, with 2,048 bytes or more of slice
  output in one job. Completion writes wait for the B responses of their
  job, so they do not add to the count while slice B responses are held.

Bus timeout
-----------

Each tracker stores the cycle count at which a burst was loaded into the AR
or AW register. With ``bus_timeout_i`` not 0, a burst still outstanding
``bus_timeout_i`` cycles after its AxVALID rose is reported once on
``timeout_o`` with its slot, normally one cycle later. A burst that has not
been accepted by the interconnect counts as outstanding. Reports go out one
per cycle, reads before writes, so a report may be a few cycles late when
several bursts expire together. The limit is registered, and a change
applies from the next cycle.

Drain and reset
---------------

``drain_i`` is registered, so a drain takes effect in the cycle after it
rises, and ``idle_o`` is low for the two cycles after it rises. While the
drain is in effect no burst is requested. The W data of every burst
already loaded into the AW register is sent, and every R and B is taken. R
data, queued commands, read packets, closed write bursts without an AW and
partial write data are discarded, and every command and input beat offered
is accepted and dropped. Error and timeout reports continue. ``idle_o`` is
high when no burst is outstanding or waiting in an AXI register and every
buffer is empty. ``drain_i`` must stay high until ``idle_o`` is high, after
which the master is empty and can be used again without a reset.

``rst_ni`` resets every control flop and abandons outstanding transactions,
so the interconnect must be reset with it. In reset and in the first cycle
after it, every ready and valid output is low.

Timing and area
---------------

The read buffers of ``RdTable``, ``RdSlice`` and ``RdRecord`` and the slice
write buffer are held in register-file macros, and every other array is at
most 4,096 bits of flops. The decoder's ``slp_job``, which holds this unit,
synthesizes to 41,987 cells, 11,659 of them registers, and 7,414 square
micrometres of cells, against 83,653 cells, 23,401 registers and 12,794
square micrometres with the buffers in flops (``make synth-unit
UNIT=slp_job``). ``make pnr-slp_job`` routes it with its five macros
without router DRC violations, meets setup and hold at both corners (worst
setup slack 259.9 ps at WC) and proves the routed netlist equal to the
RTL.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``ar_hs_*``, ``aw_hs_*``, ``w_hs_*``
     - AxVALID and WVALID stay high with stable payload until taken
   * - ``ar_no_page_cross``, ``aw_no_page_cross``, ``ar_len_max``,
       ``aw_len_max``
     - no burst crosses 4 KB or exceeds 16 beats
   * - ``rd_out_limit``, ``wr_out_limit``
     - at most eight read and eight write bursts in flight
   * - ``r_id_known``, ``r_burst_outstanding``, ``rd_beat_has_burst``,
       ``rd_beat_not_dropped``
     - every R beat belongs to an outstanding burst and finds buffer room
   * - ``issue_data_buffered``, ``issue_pop_owed``
     - a write burst is granted only with all of its data buffered, and W
       takes only owed beats that its buffer presents
   * - ``snap_beat_not_stalled``
     - a saved-set beat of a held command is taken at once
   * - ``ram_fifo_count_sum``, ``ram_no_read_of_write``
     - a RAM buffer counts every entry once, and never reads the word it
       writes
   * - (simulation only)
     - W beats per burst equal AWLEN + 1, counted apart from the W engine
   * - ``drain_held``, ``no_issue_in_drain``
     - ``drain_i`` stays high until idle, and no burst is loaded in a drain
   * - ``rd_out_hold``
     - a packet beat stays, unchanged, until taken, except in a drain

Verification
------------

``dv/unit/axi/tb_axi.sv`` drives every stream with random commands and
random producer and consumer backpressure against ``axi_mem``, an AXI4 slave
memory with random latency (long requests of 100 and 200 cycles), random
ready and valid gaps on every channel, R beats of different IDs interleaved
beat by beat, SLVERR and DECERR by 512-byte address range, and an address
range that never answers. The testbench rebuilds every expected packet and
memory image from the commands alone. It checks every read packet byte by
byte with its ``lo``, ``count``, ``last`` and ``err``, the record placement
and capacity, each header check and its fit flag, the slice strobes, the
completion records and their errors,
that each written byte was taken from its producer at least three cycles
before its burst's AWVALID, that no multi-beat record burst covers a header
slot, and every ``bus_err_o`` against the memory's error responses and the
slot of the data. Saved-set commands are given only with ``snap_room_o``
high, and the testbench checks that no beat of a set is stalled and that
``snap_pending_o`` is high while a command is offered and while a set has
bytes not yet written. The memory itself checks the burst attributes, the
4 KB rule, WLAST, and eight bursts in flight per direction.
``wr_pending_o`` is checked by verifying a job's memory image when its slot
falls idle, and by waiting for it as ``slp_job`` does.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Phase
     - Content
   * - bandwidth
     - 4 KB packets on ``RdSlice`` and ``RdRecord`` at a fixed latency of
       100 cycles: they keep five and four bursts in flight (at least three
       each required), 512 beats in 629 cycles
   * - in flight
     - a 4 KB packet on ``RdSlice`` and then on ``RdRecord`` with the
       consumer stalled, and 2,304 bytes on ``WrSlice`` and a 64-sub-block
       block on ``WrRecord`` at 400 cycles of B latency: the memory must see
       exactly eight bursts in flight each time
   * - saved sets
     - one set (two 16-beat bursts of ID 11 at the set address and 256
       bytes above it), a set in a range that answers SLVERR (two errors,
       charged to its slot), four sets back to back (``snap_room_o`` again at
       most 20 cycles after the last beat of a set), a drain with the first
       burst waiting on AW (its 256 bytes written, the rest not), and a set
       that is never answered (two timeout reports, then ``snap_pending_o``
       low while ``idle_o`` stays low)
   * - random, slow
     - all streams with errors, saved sets among them; the slow phase uses
       80 to 200 cycles of latency, 50% backpressure and mostly 64-sub-block
       blocks
   * - cancel
     - random cancels of queued and running commands; cancelled packets
       must be a whole-burst prefix ending in an empty last beat
   * - drain
     - ten drains in mid-traffic, with no AR or AW loaded once the drain is
       in effect,
       idle with nothing open at the memory, then traffic again
   * - reset
     - pin reset in mid-traffic with the memory, commands offered during
       the reset and taken in the first cycle they can be
   * - hang
     - every stream to the range that never answers with a 300-cycle limit,
       one report per open transaction at its limit plus one cycle; a drain
       that cannot finish; the same with the check disabled
   * - slice tail
     - 25 slice packets of 32 full beats and a 10-byte tail held back by 0
       to 24 cycles, at 2 cycles of latency with every channel ready, so
       that a tail's one-beat burst heads the W order while the tail is
       still read from the RAM buffer (a probe of the buffer requires this
       at least once)

A run takes about 5 seconds in Verilator (``verilator --binary --assert
--timing -Wno-fatal -f dv/unit/axi/files.f --top-module tb_axi``) and in the
simulator (``--top tb_axi``). The paths in ``files.f`` are relative to the
repository root. ``+seed=N`` changes the random seed.
