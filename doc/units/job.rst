Job control
===========

``slp_job`` is the host side of the engine. It holds the APB4 registers and
the interrupt, reads job descriptors, prepares each job, offers it to the
syntax port, and writes a completion record when the job is over. Its bus
side, ``slp_axi``, is described in the AXI4 master section. The unit is built
from six blocks.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``slp_job_regs``
     - APB4 completer, register file, interrupt
   * - ``slp_job_fetch``
     - descriptor read and checks, initial-state load, input read command,
       table header load
   * - ``slp_job_seq``
     - job start, running job, closing job, completion queue and completion
       write, error charging
   * - ``slp_job_srst``
     - soft reset sequencer, ``BUS_HANG``
   * - ``slp_job_gate``
     - packet gate on the job input stream (slice bytes or records)
   * - ``slp_job_sets``
     - kind and slot of each saved set in flight, for the completion flags

Resets
------

``slp_job_srst`` and ``slp_axi`` sit on ``rst_ni`` (the synchronized pin
reset), so that the bus survives a soft reset and the sequencer can finish
the reset it requests. Every other flop of the unit, the registers included,
sits on ``eng_rst_ni``, which the pin reset and the soft reset both assert.
``BUS_HANG`` is the only register state on the pin reset.

``pready_o`` comes from a flop on ``eng_rst_ni``. It is low while the
register logic is in reset and high from the first cycle after
``eng_rst_ni`` is released. With the two synchronizers of the top level this
is the fifth cycle after ``rst_ni`` rises. A transfer whose access phase
falls in a reset waits and completes in the first cycle with ``pready_o``
high.

Registers
---------

Offsets, fields and reset values are those of ``doc/interface.rst`` and
``slp_pkg``. Every access completes in its access phase. ``pstrb_i`` and
``pprot_i`` are ignored, so every write is a full word. A write takes effect
at the end of its access phase.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Behavior
   * - ``CTRL``
     - ``ENABLE`` is read-write and allows descriptor reads. The other bits
       are commands, acted on when written as 1. ``SOFT_RESET`` reads 1 from
       the cycle after its write until the soft reset is complete (and for
       good after a drain timeout), the others read 0.
   * - ``STATUS``
     - ``BUSY`` is ``(ENABLE and DESC_TAIL != DESC_HEAD)`` or a descriptor
       read, a prepared job, a running, closing or completing job, a table
       load or a soft reset. ``TABLES_VALID`` is the arithmetic engine's
       ``tables_valid``. ``TABLE_LOADING`` covers a header load from the
       command to its interrupt. ``RUNNING`` is ``job_active_o``.
       ``CMPL_ERR`` and ``CMPL_ERR_SLOT`` (the descriptor slot of the job
       whose completion write failed) stay until ``CMPL_ERR_CLEAR``.
   * - ``IRQ_STATUS``
     - Each bit is set by its event and cleared by writing 1. A bit set in
       the cycle of its clear stays set. ``irq_o`` is
       ``|(IRQ_STATUS & IRQ_ENABLE)``, combinational from the two registers.
   * - ``DESC_TAIL``
     - A write is ignored when ``(value - DESC_HEAD) mod 32`` exceeds 16.
   * - ``CMPL_TAIL``
     - A write is ignored when ``(CMPL_HEAD - value) mod 32`` exceeds 16.
   * - ``DESC_HEAD``, ``CMPL_HEAD``, ``JOB_COUNT``, ``ID``, ``STATUS``
     - Read-only, writes are ignored without an error.
   * - other offsets
     - ``pslverr_o`` high, read data 0, no effect. Offsets that are not a
       multiple of 4 are other offsets.

.. list-table:: Interrupt events
   :header-rows: 1
   :widths: 25 75

   * - Bit
     - Set when
   * - ``JOB_DONE``
     - a completion record got an OKAY response, in the cycle
       ``CMPL_HEAD`` and ``JOB_COUNT`` advance
   * - ``JOB_ERROR``
     - as ``JOB_DONE``, for a record whose code is not 0
   * - ``CMPL_ERR``
     - a completion record got an error response
   * - ``BUS_HANG``
     - ``slp_axi`` reports a bus timeout (rising edge of ``timeout_o``) or a
       soft reset drain times out
   * - ``TABLE_DONE``
     - a header load ended with ``tables_valid`` high
   * - ``TABLE_ERROR``
     - a header load ended with ``tables_valid`` low, or ``TABLE_LOAD`` was
       written while ``BUSY`` was high
   * - ``SOFT_RESET_DONE``
     - the first cycle after a soft reset in which the registers are out of
       reset

Job pipeline
------------

A job passes through the stages below. Each stage holds one job, except the
completion queue, which holds two. A job's slot is its descriptor index
(``DESC_HEAD[3:0]`` when it was read), and every bus transaction of the job
carries it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - next job
     - descriptor read, checks, initial-state load, input read command
   * - head
     - the next job is offered with ``head_valid_o`` or retired as not run
   * - running
     - from ``job_start_o`` to ``job_end_i``
   * - closing
     - first error taken from ``slp_err``, output packet closed
   * - completion queue
     - waits for the job's writes, ring space and the completion write

Descriptor read
~~~~~~~~~~~~~~~

While ``ENABLE`` is set, no soft reset or header load is in progress and the
next-job stage is empty, a descriptor is read from
``DESC_BASE + 64 * DESC_HEAD[3:0]`` on stream ``RdDesc``. ``DESC_HEAD``
advances in the cycle after the last beat arrives. Clearing ``ENABLE`` stops
further reads only. A job already read is still prepared, run or retired.

The descriptor is checked one beat at a time, and its job fails with
``ErrDesc`` when any of these holds: standard above 1; H.265 with init type
3; QP above 51; zero count 3; the record address not 16-byte aligned; the
record length not a multiple of 16; field flag with H.265; sign hiding flag
with H.264; decoder slice length 0; word 0 bit 15, bits [31:8] of words 2,
5, 8, 10 or 12, word 13 bits [31:2] or any bit of words 14 and 15 set. In the
cycle after the last beat, the enabled addresses are checked for 512-byte
alignment: the init address when ``INIT_SAVED`` is set, and each save address
whose ``SAVE_WPP`` or ``SAVE_DEP`` bit is set. A misaligned one is
``ErrDesc`` as well. Addresses of kinds that are not enabled are passed on
unchecked.

The cycle after the last beat settles the job's first fault in this order:
an error beat in the descriptor (``ErrAxiRead``), a failed check
(``ErrDesc``), tables not valid (``ErrTablesInvalid``). A job without a fault
is prepared.

Preparation
~~~~~~~~~~~

A job that initializes from the table image reads 512 bytes at
``TABLE_BASE + 1024 + 512 * {standard[0], init_type, slice_qp}`` on stream
``RdTable``. A job with ``INIT_SAVED`` reads 512 bytes at its init address
on the same stream, with the same command and ID. ``init_start_o`` pulses in
the cycle the read command is taken, and the 32 beats are passed to
``slp_ctx`` unchanged, error beats included.

The read of a saved set is offered only while ``snap_pending`` of
``slp_axi`` is low and the running job, if any, has no enabled save address
equal to the init address. Sets are 512-byte aligned, so an equal address
is the only overlap. Once offered, the command stays offered until taken,
even if a snapshot to another address starts meanwhile. A saved-set job
therefore waits for a writer that is still running, and for every snapshot
write that is buffered or unanswered, but not for jobs that save elsewhere.
At a fixed memory latency of 100 cycles, ``make unit-job`` measures its
start 157 cycles after the end of a writer that took the wavefront set in
mid-job, and 286 (encoder) or 288 (decoder) cycles after the end of a writer
that saved the dependent-slice set at its end, because that set's B
responses come first.

In parallel the input read command is given: slice bytes on ``RdSlice``
(decoder, ``slice_addr`` and ``slice_len``) or records on ``RdRecord``
(encoder, ``record_addr`` and ``record_len``).

While the job is in the next-job stage, a read error charged to its slot
(``bus_err_o``, or an error beat of its initial states) gives it
``ErrAxiRead`` and a bus timeout of its slot ``ErrBusTimeout``, the first one
counting. The stage is complete when both commands were taken and the
initial-state packet has ended.

Head
~~~~

The complete next job is at the head when no job is running or closing, the
completion queue has a free entry, the completion ring is not full
(``CMPL_HEAD - CMPL_TAIL != 16``), no completion error is held, the previous
job's output command was taken, no soft reset is in progress and
``eng_idle_i`` is high. Then, in the same cycle:

* a job with a fault, or any job while ``tables_valid_i`` is low, is
  retired (see Not-run jobs);
* any other job with ``idle_state_i == IdleTable`` is offered:
  ``head_valid_o`` is high with ``head_tag_o``.

Once offered, the job stays offered until ``begin_i`` or a soft reset, even
if a head condition falls meanwhile, because the port answers a begin in the
cycle after it sees ``head_valid_o``. A ``CTRL.ABORT`` write while no job runs and the
head is offered, without ``begin_i`` in that cycle, withdraws the offer in
the next cycle. If ``begin_i`` then arrives (the port had decided on it in
the cycle of the abort), the job starts and ``ErrHostAbort`` is its first
error, as for a begin and an abort in one cycle. Otherwise the job is retired
in that cycle with ``ErrHostAbort``. ``begin_i`` is honored only while
``head_valid_o`` is high. ``head_tag_o`` always shows the tag of the next-job
stage.

Start and run
~~~~~~~~~~~~~

``begin_i`` in cycle *n* gives ``job_start_o`` in *n* + 1. ``job_cfg_o`` and
``job_active_o`` change in *n* + 1, and ``job_active_o`` stays high up to and
including the cycle of ``job_end_i``. ``job_cfg_o`` keeps its value until the
next start. The output write command (``WrRecord`` with the record address
and capacity, or ``WrSlice`` with the slice address and capacity) is given
from *n* + 1. The next-job stage is free from *n* + 1 and reads the next
descriptor.

A bus error or timeout charged to the next job in the cycle of its begin, or
recorded on it while it was offered, is sent to ``slp_err`` in the start
cycle.

While a job runs, ``err_o`` (source ``ErrSrcJob``) carries, in this order of
priority: a read or write error of its slot (``ErrAxiRead``,
``ErrAxiWrite``), a bus timeout of its slot (``ErrBusTimeout``), decoder
record overflow after its write command was taken (``ErrRecordOverflow``)
and a ``CTRL.ABORT`` write (``ErrHostAbort``). ``err_o`` is combinational.
In the cycle after ``err_valid_i`` first rises during the job (not counting
the start cycle, in which it may still show the previous job's error),
``rd_cancel_i`` cancels the job's input read. ``overflow_i`` in any cycle of
the job except the start cycle marks the job as overflowed.

``wait_mem_o`` is high in a running cycle in which the decoder's record beat
waits for ``rec_ready_o``, the encoder's byte beat waits for
``sout_ready_o``, or the encoder walk is ready for record data that has not
arrived while the job's record packet has not ended.

``rec_hdr_done_o`` and ``rec_hdr_fits_o`` carry the header checks of the
record writer in ``slp_axi`` to the syntax port, which answers each decoder
block on the check of its header. The sequencer counts the headers placed
in the running job.

Closing
~~~~~~~

``job_end_i`` in cycle *E* moves the job to the closing stage in *E* + 1
with the statistics of ``stats_i`` in cycle *E* and its cycle count (cycles
from ``job_start_o`` to ``job_end_i``, both included). There:

* the job takes ``slp_err``'s ``err_code_i`` and ``err_pos_i`` if
  ``err_valid_i`` is high and the job has no error yet. ``slp_err`` keeps
  them until the next start, which can't come while the job is closing.
* a decoder job pulses ``rec_end_i`` of ``slp_axi`` for one cycle (from
  *E* + 1, once its write command was taken and ``eng_idle_i`` is high) to
  flush its record packet. The port ends a job only once the record beats
  of its blocks have been taken, and the wait for ``eng_idle_i`` keeps any
  beat still in the engine from going uncounted. A job that a bus time-out
  ended without ``job_end_i`` does not wait for ``eng_idle_i``, because its
  engine may wait for lost data.
* an encoder job whose byte packet had no beat with ``last`` sends an empty
  beat with ``last`` to close it.
* the record byte count is sampled: ``rec_bytes_o`` of ``slp_axi`` for the
  decoder, and for the encoder the bytes of the job's own record packet
  taken by the walks while the job was active and had no error
  (``stats_i.record_bytes`` is not used).

The job enters the completion queue in the cycle after its packet is closed.
A job without an error code but with ``overflow_i`` seen gets
``ErrStreamOverflow``. A decoder job whose code is ``ErrRecordOverflow``
reports one block more than the headers that the record writer placed in
the job, which names the block that did not fit, because the walk may
already have taken later blocks. The next job can be offered from *E* + 3
(decoder) or *E* + 2 (encoder whose packer sent ``last``). With the port's registered
begin the next ``job_start_o`` comes 5 or 4 cycles after ``job_end_i`` at
the earliest, as measured in the unit test.

Completion write
~~~~~~~~~~~~~~~~

The oldest queued job is written when ``wr_pending_o`` of its slot is low,
the ring is not full, no completion error is held and no soft reset runs.
The record goes to ``CMPL_BASE + 32 * CMPL_HEAD[3:0]`` through the
``WrCmpl`` command and ``cmpl_i``. Its fields are frozen when the write
starts.

.. list-table:: Completion record fields
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``tag``
     - descriptor tag (undefined for a descriptor read error)
   * - ``code``
     - first error, 0 for success
   * - ``flags``
     - bit 0 code not 0, bit 1 overflow seen, bit 2 not run, bits 3 and 4
       a wavefront and a dependent-slice set written
   * - ``err_pos``
     - ``slp_err``'s byte position, 0 without an error from ``slp_err``
   * - ``stream_bytes``, ``regular_bins``, ``bypass_bins``, ``term_bins``,
       ``blocks``
     - ``stats_i`` in the cycle of ``job_end_i``
   * - ``record_bytes``
     - as sampled in the closing stage
   * - ``cycles``
     - ``job_start_o`` to ``job_end_i``, both included, saturating

On ``cmpl_done_o`` without ``cmpl_err_o`` the job leaves the queue,
``CMPL_HEAD`` and ``JOB_COUNT`` advance and ``JOB_DONE`` (and ``JOB_ERROR``
for a code not 0) is set. On ``cmpl_err_o`` the job stays at the queue head,
``CMPL_HEAD`` stays, ``STATUS.CMPL_ERR`` and ``CMPL_ERR_SLOT`` are set with
the job's slot and ``IRQ_STATUS.CMPL_ERR`` is set. No job is offered or
retired and no completion is written until ``CTRL.CMPL_ERR_CLEAR``, after
which the same record is written again to the same place.

Not-run jobs
~~~~~~~~~~~~

A retired job goes through closing and the completion queue like any other,
in ring order, with the ``NotRun`` flag, its code and zero statistics. If
its input read command was taken, the packet gate is told to drop its
packet and ``rd_cancel_i`` cancels the read, both in the cycle after the
retirement.

Late errors
~~~~~~~~~~~

A read or write error or a timeout charged to the slot of a closing or
queued job sets its code if it has none yet. One that arrives after the
job's completion write started is not recorded. Errors of slot ``SlotNone``
(table header) are not charged to a job, and a timeout of that slot still
sets ``BUS_HANG``.

Table header load
-----------------

``TABLE_LOAD`` written while ``BUSY`` is 0 pulses ``tbl_load_o`` in the next
cycle and reads 384 bytes (24 beats) at ``TABLE_BASE`` on ``RdTable``,
passed to ``tbl_beat_o`` unchanged. After the last beat the unit waits for
``tbl_busy_i`` to fall, then sets ``TABLE_DONE`` or ``TABLE_ERROR`` by
``tables_valid_i``. No descriptor is read while the load runs. A
``TABLE_LOAD`` written while ``BUSY`` is 1 is dropped and sets
``TABLE_ERROR``.

Soft reset
----------

``SOFT_RESET`` written in cycle *W* starts the drain in *W* + 1:
``drain_o`` rises, ``slp_axi`` stops new bursts, every command and beat
valid of the unit toward ``slp_axi`` is withdrawn, and read beats are taken
and dropped. When ``slp_axi``'s ``idle_o`` and ``port_idle_i`` are both high,
``eng_rst_req_o`` is high for four cycles from a flop. The unit then waits
until its registers are out of reset, sets ``SOFT_RESET_DONE`` and drops
``drain_o`` in the next cycle. ``drain_o`` is high for the whole sequence.

If ``BUS_TIMEOUT`` is not 0 and the drain lasts ``BUS_TIMEOUT`` cycles,
``BUS_HANG`` and its interrupt are set, and the unit stays in the drain with
``drain_o`` and ``STATUS.SOFT_RESET`` high until the pin reset. A soft reset
written during a soft reset is ignored.

Stall causes
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Stall
     - Cause
   * - no descriptor read
     - ``ENABLE`` low, ring empty, next-job stage full, header load or soft
       reset
   * - next job not complete
     - descriptor, initial-state or input command backpressure, or
       initial-state data still arriving
   * - no head offer
     - a job running or closing, completion queue full, completion ring
       full, completion error held, previous output command not taken,
       ``eng_idle_i`` low, bank not loaded
   * - closing not done
     - output command of the job not taken, or the empty byte beat not taken
   * - completion not written
     - writes of the job pending, ring full, completion error held

Bus interface use
-----------------

``slp_job`` drives ``slp_axi`` with one command per job and stream: the
descriptor, initial-state and input read commands come from the next-job
stage, the output write command at job start and the completion command from
the completion queue. During a drain all command and beat valids toward
``slp_axi`` are low and every ``rd_ready_i`` is high. ``in_valid_o`` is
masked by the drain, so a beat may be withdrawn when a drain starts.

Saved-set writes
~~~~~~~~~~~~~~~~

``slp_ctx`` takes a snapshot copy only while ``snap_room_o`` of the stream is
high. In the cycle the copy is taken (``snap_take_i``), ``slp_job`` gives the
``WrSnap`` command: the running job's save address of the kind in
``snap_kind_i``, 512 bytes and the running job's slot. Room means that the
stream can take the command in that cycle. The 32 beats of the set pass from
``slp_ctx`` to ``slp_axi`` unchanged. The set's bursts count in
``wr_pending_o`` of the slot, so the job completes only after their B
responses.

A running job marks each kind that it took, and the completion flags show
the marks that are left when its record is written. ``slp_axi`` reports a
failed burst by slot and stream only, so ``slp_job_sets`` keeps the kind and
slot of every set in command order and follows the B responses of ID 11,
two per set, which come back in that order. An error response clears the
mark of its set's kind in the job of its slot, whether that job runs, closes
or waits in the completion queue. A bus timeout charged to the slot clears
both marks, because it names no stream. A burst that the timeout retires may
still answer later and shift the order, which leaves the flags of later sets
undefined until the host resets the engine, as it must after a timeout.

Packet gate
~~~~~~~~~~~

The job input stream (``RdSlice`` in the decoder, ``RdRecord`` in the
encoder) reaches the engine through ``slp_job_gate`` as ``in_beat_o``,
``in_valid_o`` and ``in_ready_i``. Packets arrive in job order and every job
is either started or retired in that order, so the gate needs only a count
of packets to discard and a flag for the running job's own packet:

* ``job_start_o`` marks the next packet as the running job's own. Its beats
  are passed with the engine's ready.
* a retirement with an input read adds one packet to discard.
* the first cycle of ``err_valid_i`` after the start cycle (an abort), or
  the job's end, turns the rest of the own packet into a packet to discard.
  No beat is passed in that cycle.
* packets to discard come ahead of the own packet and are taken at full
  rate with ``rd_ready_i`` high.

The engine therefore sees only beats of the running job and none after its
abort, and a packet can't be left half read for the next job. Nothing is
decided while a job runs, so the own packet is always the last one decided
and a count is enough. The count is bounded by ``JobRing`` + 1.

Checks
------

Assertions cover: ``begin_i`` only with ``head_valid_o``, ``job_end_i`` only
while running, one source per closing entry, the completion queue bound, a
completion result only while waiting for one, the completion ring never
overrun, command valids held until taken (outside a drain), a stable
completion record while offered, table stream beats routed, a header load
only with an empty next-job stage, ``idle_reserve_o`` only for table jobs,
no ``init_start_o`` in a start cycle, a table job starting only on a loaded
bank, the engine reset request only after a drain and from its state, and
``BUS_HANG`` sticky.

Unit test
---------

``dv/unit/job/tb_job.sv`` runs the decoder and the encoder variant side by
side, each with ``slp_err``, ``slp_axi``, an AXI4 memory with random latency,
backpressure, error and never-answering address ranges, and a behavioral
engine that stands in for the port (registered begin like the real one), the
walks, the bit window or packer, the context bank and the table engine.
The engine model fails on any input beat offered outside the running job's
own packet, including one after the job's abort.
Expected completion records come from the descriptors the test wrote and the
statistics its engine model drove. The test covers every register field and
reset value, ring pointer limits, unmapped offsets, a W1C racing its set,
every descriptor check, tables invalid and a failed header load, snapshot
chains (used, missing, after a retired job, after a failed job), 70 random
jobs with faults, unit errors and overflows, host abort (running, idle and
during a completion write), read errors of the running job, the prefetched
job (whose input must never reach the engine, with a clean job behind it),
the descriptor and the initial states, a host abort of a head job that is
never begun, write errors,
source priority in ``slp_err``, the watchdog budget and its wait exclusion,
a full completion ring, a completion error and its retry, decoder jobs
that end with record beats still buffered in the engine while record
B responses come 3,000 cycles late, a soft reset in
mid-traffic with an access through the reset, a slow slave (timeout and
``BUS_HANG`` kept over a soft reset), a slave that never answers and a port
that never goes idle (drain timeout, recovery by pin reset).

Run it from the repository root with
``verilator --binary --assert --timing -Wno-fatal -f dv/unit/job/files.f
--top-module tb_job`` or with the simulator on the same file list and top.
It prints ``PASS`` and exits 0, or prints ``FAIL`` and exits non-zero.
