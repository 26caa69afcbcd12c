Error collection and watchdog
=============================

``slp_err`` keeps the first error of the running job, aborts the job from
that error on, and runs the job's watchdog. It sits on the engine reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Description
   * - ``job_start_i``, ``job_active_i``, ``job_end_i``
     - in
     - job boundaries from ``slp_job``
   * - ``ev_i[ErrSrcN-1:0]``
     - in
     - one ``slp_err_ev_t`` per source, index ``ErrSrcJob`` to
       ``ErrSrcHevc``
   * - ``ev_take_i[ErrSrcN-1:0]``
     - in
     - per source: its event comes in the cycle in which the bits of the
       failing step are taken
   * - ``byte_pos_i``
     - in
     - byte position of the job, captured with the error
   * - ``wdog_base_i``, ``wdog_per_byte_i``, ``wdog_per_block_i``
     - in
     - ``WDOG_*`` registers
   * - ``slice_len_i``
     - in
     - descriptor word 3 of the running job (``job_cfg.slice_len``)
   * - ``block_i``
     - in
     - one-cycle pulse for every residual request of the job, in the first
       cycle in which the request holds ``wait_i`` low, also after the
       port's block count has saturated
   * - ``wait_i``
     - in
     - the engine waits on memory or the syntax port in this cycle
   * - ``abort_o``, ``err_valid_o``
     - out
     - first error seen, from the cycle after it until the next start
   * - ``err_code_o``, ``err_pos_o``
     - out
     - its code and byte position

First error
-----------

An event counts only in a cycle with ``job_active_i`` high. In the cycle of
``job_start_i`` the previous error is cleared, and an event of that cycle
belongs to the new job. The first event of a job is registered: an event in
cycle *n* raises ``err_valid_o`` and ``abort_o`` in *n* + 1, with
``err_code_o`` and with ``err_pos_o`` equal to ``byte_pos_i`` of cycle *n*.
They hold until the cycle after the next ``job_start_i``. Later events of
the job are ignored.

When the winning source has ``ev_take_i`` high, ``err_pos_o`` is
``byte_pos_i`` of cycle *n* + 1 instead, passed through in *n* + 1 and held
from *n* + 2. In the decoder the window applies a take at the end of its
cycle, so only *n* + 1 shows the bits of the failing step, and the abort
stops the window from *n* + 1 on. The decoder sets the flag for the engine
(an underrun takes the rest of the window with its event, and no bits are
taken after a range error) and for the result checks of the H.265 walk. The
other sources raise their events after the take of the failing step, and
the encoder sets no flag.

When events come in the same cycle, the lowest source index wins, then the
watchdog, then a host abort (``ErrHostAbort`` on source ``ErrSrcJob``). So a
unit error and a ``CTRL.ABORT`` in one cycle record the unit error, while a
bus error from ``slp_job`` in that cycle wins over both.

Watchdog
--------

The watchdog fires when the job's counted cycles exceed
``WDOG_BASE + WDOG_PER_BYTE * slice_len + WDOG_PER_BLOCK * blocks``. A cycle
counts while the job is active, before its ``job_end_i``, without
``wait_i`` and before its first error. The start cycle counts unless
``wait_i`` is high.

No multiplier is used. From the start the per-byte term is built as a
shift-and-add product, one bit of ``slice_len`` per cycle, so it is complete
at most 32 cycles after the start (earlier when the high bits of the length
are 0). The per-block term grows by ``WDOG_PER_BLOCK`` in the cycle after
each ``block_i`` pulse. The port pulses ``block_i`` when a residual request
enters its queue, which is the first cycle counted for the block, rather than
when the walk takes it. Both terms are kept as a low and a high half,
and the carry out of the low half reaches the high half one cycle later, so
that no adder is wider than 33 bits. The three terms are summed into a
registered 65-bit budget in three cycles: the low halves of the two terms,
then the base and the high halves, then the carry between the halves. The
budget therefore follows a change of its inputs three cycles later. The
comparison is made only once the product is complete, so a budget below
about 36 cycles fires late rather than early. The count saturates at 2^48 -
1 cycles. The register values are read live, so they must not change while
a job runs.

A ``block_i`` pulse in cycle *n* reaches the budget in *n* + 4. The count is
delayed by three cycles before the comparison, so that the count of the
cycles before *n* meets the budget that holds every block pulsed before *n*,
and the rule above holds exactly. The comparison is registered. A count
that exceeds the budget in cycle *n* gives an ``ErrWatchdog`` event in
*n* + 4 and ``err_valid_o`` in *n* + 5, with ``err_pos_o`` equal to
``byte_pos_i`` of *n* + 4. The event is raised only while the job is active,
before its ``job_end_i`` and before its first error.

Checks
------

Assertions cover a start only with ``job_active_i``, the error held with its
code until the next start, no valid error with code ``ErrNone`` and no event
with code ``ErrNone``. The unit test of ``slp_job`` exercises source priority
(two units in one cycle, a unit error against a host abort in one cycle),
the error position (read a cycle later for a decoder event with
``ev_take_i``), the abort of the running job, the watchdog budget
(firing between the budget and the budget plus the abort latency) and the
exclusion of wait cycles.
