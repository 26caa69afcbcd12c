Syntax port
===========

``slp_port_dec`` and ``slp_port_enc`` are the front end of the syntax port.
They take the parser's requests in order, carry out the job sequencing of the
begin and terminate requests, turn syntax bins into engine requests, queue
residual blocks for the walk of the job's standard and answer every request
in request order. The engine request channel is shared with the walks
through a multiplexer in the port.

Both variants instantiate ``slp_port_front``, which holds every part that the
two have in common. The variant files keep only what differs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``slp_port_front``
     - input queue, job states, issue stage, residual queue, bin request
       multiplexer, stall cause
   * - ``slp_port_check``
     - field checks of the oldest request, its engine bins
   * - ``slp_port_snap``
     - offer of a snapshot copy to the context store, the copy until its
       last beat, the dependent-slice save before a terminate bin
   * - ``slp_port_rob``
     - reorder buffer, queue of the entries of open residual blocks, queue
       of decoder blocks awaiting their record check, response register,
       abort of owed responses on a drain
   * - ``slp_port_dec``
     - own ``slp_bin_req_t`` requests, the queue of own requests awaiting
       results, the results written into the reorder buffer, the ownership
       of the engine between own and walk requests, the terminate wait and
       ``trail_check_o``
   * - ``slp_port_enc``
     - own ``slp_enc_bin_t`` requests with their values, the echoed
       response values, the completion of a long bypass request at its last
       group, the ``TermMustEnd`` value check

Structure
---------

A request passes through four parts.

1. An input queue of two entries registers the request channel, so nothing
   at the engine depends on ``syn_req_i`` in the cycle it arrives.
2. The issue stage takes the oldest request, checks it, and carries it out:
   it sends its engine requests, forwards a unit, queues a residual block,
   or completes it at once. It takes at most one request per cycle.
3. A reorder buffer of eight entries holds one entry per owed response.
   An entry is written when its request is issued and completed in place by
   the engine results (decoder), the walk's done pulse (encoder blocks), the
   record check of the block's header (decoder blocks), the end of the job
   (a terminate bin that ends it) or the entries ahead of it (unit
   requests).
4. The oldest completed entry moves into a response register, one per
   cycle, which drives ``syn_rsp_o``.

The residual queue holds four blocks between the issue stage and the walks.
A block counts as open from the cycle it is queued to the walk's done pulse.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - input queue, reorder buffer, residual queue
     - 2, 8 and 4 entries
   * - requests issued
     - one per cycle; a bypass request of more than four bins issues one
       group of four per cycle
   * - response of a request completed at issue
     - in the second cycle after it leaves the input queue, at the earliest
   * - response of a unit request
     - in the third cycle after it leaves the input queue, at the earliest
   * - ``syn_req_ready_o`` after reset
     - low during the port's reset and in the first cycle after it

Requests
--------

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - op
     - Decoder
     - Encoder
   * - ``SynRegular``
     - one ``BinRegular`` request on ``ctx_a[0]`` with ``sel`` ``SelNone``,
       every ``next`` ``NextNone``, ``cond`` ``CondAlways``; the response
       carries the bin in ``value[0]``
     - ``BinRegular`` with ``count`` 1, both contexts ``ctx``, bin
       ``value[0]``; the response echoes ``value[0]``
   * - ``SynBypass``
     - ``count`` 1 to 16 bins in ``BinBypass`` groups of four, bin 0 first,
       each group committing all its bins; bin ``j`` of the request is
       ``value[j]`` of the response
     - the same groups, carrying ``value[4g+3:4g]`` as bins 0 to 3 of group
       ``g``; the response echoes ``value`` masked to ``count`` bins
   * - ``SynTerminate``
     - one ``BinTerminate``; see Job end
     - one ``BinTerminate`` with ``value[0]``; see Job end
   * - ``SynRaw``
     - one ``BinRaw`` with ``raw_count`` ``count`` (0 to 16),
       ``raw_align`` ``align`` and ``raw_reinit`` ``reinit``; the response
       carries the engine's ``value``
     - one ``BinRaw`` with the same fields and ``count`` 0 to 16 (a count of
       0 aligns or re-initializes only); the response echoes ``value``
       masked to ``count`` bits
   * - ``SynUnit``
     - taken once ``init_wait_i`` is low; in an H.264 job forwarded on
       ``unit_o`` once the residual queue is empty and taken when the walk
       takes it, in an H.265 job not forwarded; answered as described under
       Unit requests
     - the same
   * - ``SynResidual``
     - queued for the walk of the job's standard; ``cbf`` and ``sb_count``
       are taken at the walk's done pulse, and the block is answered at the
       record check of its header (see Record check)
     - queued the same way; answered with ``cbf`` and ``sb_count`` at the
       walk's done pulse
   * - ``SynSnapshot``
     - a copy of kind ``snap`` (see Snapshots) once no block is open or
       waits for its record check, every own engine request has its result,
       ``init_wait_i`` is low and no block of the job has failed its record
       check
     - the same, once no block is open and ``arith_idle_i`` is high
   * - ``SynAbort``
     - ``ErrParserAbort`` once every earlier request has been answered,
       ``walk_idle_i`` is high, ``init_wait_i`` is low and no block of the
       job has failed its record check, answered ``RspOk``
     - the same

An engine request of the port itself is issued only when no residual block
is open and, in the decoder, no block waits for its record check. In the
decoder, the walk's requests are granted only while a block
is open and no result of an own request is outstanding, and own requests are
issued only when no result of a walk request is outstanding. Results return
in order, so each requester can take every result that arrives while it has
requests outstanding as its own. A walk may therefore pulse its done while a
dropped request of the block still waits for its result, but never while a
request of the block is on offer, because the walk is granted the engine
only while a block is open.

Checks
------

A request is rejected with ``ErrRequest`` and answered ``RspAborted`` in
these cases. The job then fails as after any error.

* A residual request outside the field ranges of its standard (H.264:
  ``cat`` above 4, ``c_idx`` 0 or 3 for categories 3 and 4, ``blk_idx``
  above 3 for category 4; H.265: ``log2_size`` outside 2 to 5, ``c_idx``
  3, ``scan_idx`` 3).
* An H.264 residual request before the first unit request of the job.
* A bypass request with ``count`` 0 or above 16, a raw request with
  ``count`` above 16, or a terminate request with ``term`` 3.
* A request with an op code above 8. Its response echoes the code.
* A begin request while a job runs. That job fails, and the begin is then
  handled as usual once the job has ended.

A rejected request and a begin inside a job wait in the input queue as a
``SynAbort`` does (see Errors and abort), so every earlier request keeps its
own result. ``ErrTermValue`` is described under Job end. The port reports
each error once, as a one-cycle ``err_o``.

Job start
---------

A begin request waits until ``head_valid_i`` is high and no job of the port
is running or ending, and not in the cycle in which ``job_end_o`` is high.
The tags are then compared. On a match ``begin_o`` is high in the next cycle,
and the begin is answered ``RspOk`` when ``job_start_i`` arrives. Requests
after the begin wait until then. The begin is owed from the cycle it leaves the
input queue, so ``idle_o`` stays low until its reorder buffer entry is written.
That entry is written ahead of any request still queued. On a mismatch the begin is answered
``RspAborted`` and the head job is left alone. Without a running job every
other request is answered ``RspAborted`` at once.

Job end
-------

A terminate request of kind ``TermEndOfSlice`` or ``TermMustEnd`` ends the
job when its bin is 1.

* Decoder. The port issues nothing after such a terminate request until its
  result has arrived. A 1 pulses ``trail_check_o``. When ``trail_done_i``
  arrives without ``abort_i``, ``job_end_o`` is high in the next cycle and
  the terminate is answered ``RspEnded`` with ``value`` 1. A ``TermMustEnd``
  bin of 0 is ``ErrTermValue``.
* Encoder. A terminate request of an end kind with ``value[0]`` 1 ends the
  job once the engine has taken it. When ``bits_done_i`` arrives without
  ``abort_i``, ``job_end_o`` is high in the next cycle and the terminate is
  answered ``RspEnded``. A ``TermMustEnd`` request with ``value[0]`` 0 is
  ``ErrTermValue`` and is not sent to the engine.

Requests that arrive after the ending terminate are answered ``RspAborted``,
and a begin waits for ``job_end_o``.

A ``TermEndOfSlice`` request with ``save_end`` and a bin of 1 saves the
dependent-slice set (``SnapDep``) first. The decoder takes the copy after the
result and pulses ``trail_check_o`` once the copy is done. The encoder takes
it before the terminate bin is sent to the engine, once ``arith_idle_i`` is
high. A bin of 0 or kind ``TermPcm`` saves nothing.

Record check
------------

A decoder block is answered only once every beat of its records has passed
the capacity check of the record writer in ``slp_axi``. The writer takes a
block's beats in order with the header last, and it pulses
``rec_hdr_done_i`` in the cycle after it takes a header beat, with
``rec_hdr_fits_i`` high if the header was placed. From its done pulse to
that check the block waits in a queue of the reorder buffer, and the walk
goes on with the next block. A walk pulses done only once no error of the
block can follow and keeps writing its records after an abort, so an error
of a later block, which reaches the port after that done, leaves the block
to its check. The walk has also judged at the done that the block fits the
record capacity, by the writer's own rule, so a check that fails remains a
guard. The oldest waiting block is completed by each
check, ``RspOk`` if it fits and ``RspAborted`` if it does not. A check with
no block waiting belongs to a block that the job's abort has already
answered, and is ignored.

An own engine request and a snapshot copy wait until no block is waiting,
so an overflow fails the job with ``ErrRecordOverflow`` before any later
syntax request is carried out and before the job can end. The walk is not
held, so later blocks may be decoded meanwhile. An abort or error of the job
answers every other owed response, but a waiting block keeps its place until
its check, because its records are written all the same. A drain answers
waiting blocks at once.

Unit requests
-------------

The port answers a unit request without the engine, but its response must
still follow the outcome of every request ahead of it, and an initialization
error of the engine is charged to it when it is the next request. The port
therefore takes a unit only while ``init_wait_i`` is low and writes its entry
as held when the unit leaves the input queue: at once in an H.265 job, and
when the walk takes it in an H.264 job. A held entry is completed
``RspAborted`` as soon as an entry ahead of it has been completed
``RspAborted``. Otherwise it is completed ``RspOk`` once every entry ahead of
it is complete or held, at the earliest in the cycle after it is written. An
abort or own error of the port leaves held entries to this rule. A unit that
waits only for the record check of earlier blocks thus keeps its place as
those blocks do, and a unit completed in the cycle of an abort keeps its
``RspOk``. A drain answers held entries ``RspAborted`` at once.

A unit taken in a cycle of ``abort_i`` or of an own error of the port, or
later in the failed job, is written as answered ``RspAborted`` and is never
held. A ``TermMustEnd`` result of 0, and a segment end whose saved set is
disabled, fail the job in the cycle of the result, and the issue stage waits
for that result, so a unit behind them is never held either.

A block that fails its record check may leave the reorder buffer before the
abort that follows reaches the port. From that check to the next job start a
unit is written as answered ``RspAborted``, and a snapshot, a ``SynAbort``,
a rejected request and a begin inside the job wait in the input queue.

``init_wait_i`` (``init_wait_o`` of ``slp_arith_dec``) is high from the
cycle after ``job_start_i``, and from the cycle after the engine takes a raw
request with ``raw_reinit``, until the cycle after the new offset has passed
its range check. After an initialization that fails it stays high until the
abort, and it is still high in the first cycle of ``abort_i``. The encoder's
port ties it low. The port takes no request in the cycle of ``job_start_i``,
and it takes the request after an own engine request only once the engine
has taken the last group of that request. The request after a begin or after
a ``SynRaw`` with ``reinit`` therefore always finds ``init_wait_i`` high
until the initialization has passed.

Outside an initialization the engine raises no error that is charged to a
request whose result it has delivered (see the arithmetic engine's decoder
errors), so a held unit behind a completed engine request needs no further
check. The wait delays the first unit of an H.264 job, and of a macroblock
after I_PCM samples, by the few cycles of the initialization.

Snapshots
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Meaning
   * - ``snap_valid_o``
     - a copy is offered; held until ``snap_ready_i``, and dropped only on
       ``abort_i`` or ``drain_i``
   * - ``snap_kind_o``
     - ``SnapWpp`` or ``SnapDep``, stable while offered
   * - ``snap_ready_i``
     - the context store takes the copy
   * - ``snap_busy_i``
     - the copy runs; high from the cycle after it is taken until its last
       beat is sent

A copy whose kind has its ``job_cfg_i.save_en`` bit low is not offered. The
port reports ``ErrSnapshotInvalid`` and answers the request ``RspAborted``,
and the job fails as after any error. Otherwise the port raises
``snap_valid_o`` in the cycle after the request leaves the input queue. From
then until the first cycle in which ``snap_busy_i`` is low after the copy was
taken, nothing else is carried out, and that cycle completes the request with
``RspOk``. A copy that has been taken always runs to its end, even after an
abort, and ``idle_o`` stays low and an aborted job does not end until it has.

Errors and abort
----------------

When ``abort_i`` rises while a job runs or ends, or the port reports an
error of its own, every owed response of the job except a decoder block
waiting for its record check and a held unit entry is completed as
``RspAborted``, the residual queue is emptied and nothing more is issued for
the job. Every later request up to the next begin is answered
``RspAborted``. ``job_end_o`` is high for one cycle once ``abort_i`` has been
high for at least one cycle and ``eng_idle_i`` is high. ``abort_i`` is ignored
outside a running job.

The port raises its own errors only once no request ahead of the failing
one is owed:

* ``ErrRequest`` and ``ErrParserAbort`` wait in the input queue until the
  reorder buffer is empty, ``walk_idle_i`` is high, ``init_wait_i`` is low
  and no block of the job has failed its record check. The requests before
  them are thus answered with their own results, the records of their
  blocks have left the walk, and the error position includes the initial
  bits of the decoder engine.
* ``ErrTermValue`` and ``ErrSnapshotInvalid`` wait until no block is open
  and every own engine request has its result. A snapshot request with a
  disabled kind also waits for the rest of the conditions of its copy.

The walks likewise raise an error of a block only once every block ahead of
it is done. A ``SynAbort`` owes nothing when it ends the job, so it is
answered ``RspOk`` and only the later requests of the job are answered
``RspAborted``.

Soft reset
----------

While ``drain_i`` is high the port accepts no new request
(``syn_req_ready_o`` is low) and issues nothing. Every owed response that is
not yet complete becomes ``RspAborted``, and the requests left in the input
queue are answered ``RspAborted`` in order. A response that was complete
but not yet shown also leaves as ``RspAborted``, including one loaded into
the response register in the cycle before the drain reaches the port. Only a
response already shown before ``drain_i`` rose keeps its payload until it is
taken, and the assertion ``drain_new_rsp_aborted`` checks this.

A begin that waits for ``job_start_i`` when ``drain_i`` rises is answered
``RspAborted`` at once, because ``slp_job`` stops offering the head and the
start may never come. The port then treats the job as running, so a
``job_start_i`` that still arrives in the next cycle is taken as usual.

Outputs for the job unit
------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Output
     - Meaning
   * - ``idle_o``
     - no response is owed: the input queue, the reorder buffer and the
       response register are empty, no begin waits for ``job_start_i`` and
       no snapshot copy is offered or running
   * - ``wait_o``
     - the watchdog does not count this cycle: no residual block is queued
       or being walked, or a response is held by ``syn_rsp_ready_i`` low
   * - ``blocks_o``
     - residual blocks of the job carried out: those done, one rejected
       with ``ErrRequest``, and one taken by the walk and not done when
       ``abort_i`` rises, if the walk held the engine in the cycle before
       (a decoder walk gets the engine only after the results of earlier
       own requests) and ``init_fail_i`` is low; saturates at 65535 and is
       cleared by ``job_start_i``
   * - ``block_o``
     - one-cycle pulse for every residual request of the job, in the cycle
       after the request enters the residual queue (the first cycle in which
       it holds ``wait_o`` low), or after it is rejected with ``ErrRequest``;
       also after ``blocks_o`` has saturated

Stall causes
------------

The port drives ``stall_cause_o`` (``slp_stall_t``) combinationally from the
signals of the same cycle. While ``job_active_i`` is high exactly one bit is
set, chosen by the first row of this table that holds. Otherwise the output
is zero. An assertion checks both.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bit
     - Condition in the port
   * - ``issue``
     - ``bin_req_valid_o`` and ``bin_req_ready_i`` are high and ``abort_i``
       is low
   * - ``window``
     - ``eng_window_i``: the decoder engine holds a group because the window
       has too few bits, or the encoder engine holds one because the packer
       takes no word (its queue is full, or its code stage waits)
   * - ``forward``
     - never set, because neither engine stalls for a context hazard
   * - ``memory``
     - ``mem_wait_i`` from ``slp_job`` (``wait_mem_o``)
   * - ``init``
     - ``eng_init_i`` (the decoder engine waits for its initial offset or
       carries out a re-initialization after raw bits), the cycle of
       ``job_start_i``, or a snapshot copy offered or running
   * - ``walk``
     - a residual block is queued or being walked
   * - ``syntax``
     - every other cycle of the job

The ``syntax`` bit also takes the few cycles that no other cause names: the
engine latency of a syntax bin whose result the port waits for, the wait for
the record check of the last block, the wait for the trailing check or the
last output byte after the terminate bin, the drain of an aborted job and the
cycle of ``job_end_o``. The encoder has no
initialization wait, so its port ties ``eng_init_i`` low.

Measured on the throughput tests (``make build/tb/sim-dec/perf_dec.res`` and
``make build/tb/sim-enc/perf_enc.res``, seed 1), in cycles of active jobs:

.. list-table::
   :header-rows: 1

   * - Test
     - Active
     - issue
     - window
     - forward
     - memory
     - init
     - walk
     - syntax
   * - ``perf_dec``
     - 116,330
     - 100,988
     - 0
     - 0
     - 0
     - 52
     - 15,130
     - 160
   * - ``perf_enc``
     - 81,642
     - 80,956
     - 0
     - 0
     - 0
     - 16
     - 491
     - 179

Verification
------------

The unit test ``dv/unit/port`` runs both variants against a behavioral
engine, walk, job sequencer and error unit, with random backpressure on
every channel and random result latency. It covers clean jobs of both
standards, mismatched begins, parser aborts, rejected residual requests,
``TermMustEnd`` of 0, host aborts at random times, walk errors, trailing
errors, early begins, rejected op codes, a drain with requests in flight
and a reset followed by requests. Requests ahead of a rejected request, an
early begin or a snapshot of a disabled kind must keep their own results.
The drain starts with the last job running, in its ``begin_o`` cycle (the
sequencer then withholds ``job_start_i``) or in its ``job_start_i`` cycle,
chosen by the seed. The test checks that no request is accepted during the
drain and that ``idle_o`` stays low while a response
is owed. Expected responses come from the test's own job scripts. The
engine's window and initialization flags and the job unit's memory wait are
driven at random, and the stall cause is checked against the priority above
in every cycle, with ``walk`` and ``syntax`` checked only as the remainder.
``init_wait_i`` rises as the engine's does, after each job start and each
raw request with ``raw_reinit`` that the engine takes, and falls after a
random delay. No unit may be forwarded while it is high. No response of a
job other than its begin may be ``RspOk`` after a response of that job was
``RspAborted``.
A model of the context store takes each offered copy after a random delay and
stays busy for 1 to 40 cycles. The test checks the kind of every copy, that
nothing is carried out from an offer to the end of its copy, that no engine
result is outstanding when a copy is taken and that a snapshot is answered
only after its copy. Jobs enable both kinds, except one job kind that enables
one and sends a snapshot of the other or a segment end with ``save_end``,
which must fail with ``ErrSnapshotInvalid``. In the decoder, a model of the
record writer checks each block's header after a random delay of up to 60
cycles, in walk order, and in walk error jobs it may fail a header, which
fails the job's later headers as well and aborts the job. The test checks
that no block is answered ``RspOk`` before its header has been checked and
placed, and that no own engine request, snapshot copy or trailing check
starts while a check is owed.
