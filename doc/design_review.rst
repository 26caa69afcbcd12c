Design review
=============

The plan was reviewed three times by reviewers who had no part in it and
worked concrete cases through it. The first review (R) covered the
architecture plan. The second (S) covered the plan with its first revisions
and nothing had been run. The third (P) covered the project's own
specification (this folder's interface and microarchitecture documents)
after the bin request interface, the terminate kinds and the job rules had
been changed. Every fault that held for the plan is listed with its fix and
the test or run that covers it. Tests are top-level tests (``make top``,
named as in ``dv/tb.mk``) unless a unit test (``make unit-<name>``) or
another target is named. The known-issues list in the README says which of
these runs do not pass yet.

Architecture plan
-----------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two significance flags of one pair share a context; bin B used the
       old state and one transition was lost.
     - high
     - ``NextSame`` decodes bin B on the successor state and writes one
       merged state.
     - ``same_ctx`` (both variants), context banks compared after every
       block in every test, ``unit-arith``
   * - R2
     - Macroblock and CU syntax bins precede the first residual bin, so a
       residual-only engine loses sync.
     - high
     - The syntax port carries every bin of the slice in order; residual
       blocks are requests on it.
     - ``random`` (both variants), ``unit-port``
   * - R3
     - Wavefront rows start from a snapshot that the plan could not take.
     - high
     - Snapshot requests and a per-job init source; a snapshot job after a
       failed job completes with ``ErrSnapshotInvalid``.
     - ``wavefront``, ``err_snapshot``, ``unit-ctx``
   * - R4
     - A header slot inside a burst deadlocked the record write stream.
     - medium
     - Sub-block bursts end before the next reserved slot; headers are
       one-beat bursts.
     - ``all_coded``, ``unit-axi``
   * - R5
     - The Ghent thesis's table B.8 gives other last_significant ranges for
       chroma DC and AC than the standard.
     - medium
     - The standard's ctxBlockCatOffset values; the thesis misprint is a
       stated deviation.
     - ``avc_ctx``, ``thesis``, ``model-check``
   * - R6
     - A read error of a prefetched job aborted the running job.
     - high
     - Every transaction carries its job slot and errors are charged to it.
     - ``err_prefetch_slice``, ``err_prefetch_init``, ``err_late_write``
   * - R7
     - A final terminate bin of 0 was no error, so half of the corruptions
       went unflagged.
     - high
     - Terminate kinds; ``TermMustEnd`` requires 1; the stop bit and the
       trailing bytes are checked.
     - ``corrupt``, ``err_term_value``, ``err_trailing``
   * - R8
     - The completion head advanced past a failed completion write.
     - medium
     - Sticky ``CMPL_ERR`` with the slot; jobs wait until it is cleared.
     - ``err_cmpl_write``, ``unit-job``
   * - R9
     - An engine-only reset in mid-burst corrupted the interconnect.
     - medium
     - The pin reset is whole-domain; the soft reset drains the bus first
       and a drain time-out becomes a bus hang.
     - ``reset_pin``, ``reset_soft``, ``unit-job``, ``unit-axi``
   * - R10
     - The watchdog counted memory stalls.
     - medium
     - Memory waits are excluded; a separate bus time-out.
     - ``stalls``, ``err_watchdog``, ``err_bus_timeout``
   * - R11
     - A table lookup after the bin decision missed 3.0 ns.
     - high
     - Extended rows built at table load; forwarding selects among fetched
       rows; the walk precomputes the bypass commit table.
     - ``make synth`` (doc/implementation.rst)
   * - R12
     - The encoder stalled on every resolved outstanding run.
     - high
     - A resolved run leaves with the cycle's other bits when it fits 64
       bits.
     - ``perf_enc``, ``long_outstanding``, ``unit-arith``
   * - R13
     - Both context banks behind one wrapper exceeded the macro threshold.
     - medium
     - One flop wrapper per bank.
     - ``make synth`` memory report
   * - R14
     - Two macroblocks per word of a single-port buffer wrote back a stale
       half.
     - medium
     - Read once, hold, write once; a read of a pending word is served from
       the register.
     - ``avc_widths``, ``unit-nbr``, ``make formal`` (line buffer proof)

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A parser cannot know which end_of_slice_flag is 1, and I_PCM decodes
       a terminate of 1 in mid-slice, so one "final" flag was wrong either
       way.
     - high
     - Terminate kinds: end-of-slice and PCM accept either value; only
       must-end requires 1.
     - ``terminate_pcm``, ``err_term_value``
   * - S2
     - A job that failed before it ran made every later begin mismatch.
     - high
     - A mismatched begin is answered ``RspAborted`` and the head job is
       left alone; failed jobs complete without a begin.
     - ``err_prefetch_slice``, ``err_desc``, ``unit-port``
   * - S3
     - Extended rows were too shallow for consecutive groups on one
       context.
     - high
     - Rows reach the states that the group in the decode stage can leave,
       and the next group selects among them.
     - ``same_ctx``, ``perf_dec``, ``unit-arith``
   * - S4
     - The encoder's record input had no length, so prefetch ran past it.
     - medium
     - The descriptor gives the record length; a request beyond it is
       ``ErrRecordUnderrun``; the decoder reports record bytes written.
     - ``enc_record_errors``, ``enc_roundtrip``
   * - S5
     - A soft reset lost a pending syntax response and the parser waited
       for ever.
     - medium
     - The port answers every accepted request with ``RspAborted`` before
       the reset, and aborts requests until the next begin after it.
     - ``reset_soft_parser``, ``unit-port``
   * - S6
     - The encoder budget did not reach 1.8 bins per cycle on whole jobs.
     - medium
     - The encoder walk packs bypass bins in fours and regular bins in
       pairs across syntax elements.
     - ``perf_enc``, ``unit-hevc``

Review of the project's specification
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - P1
     - A group on the context that the previous group is still deciding
       needed rows two to four transitions deep.
     - high
     - The engine fetches, during the decision, the rows of every state the
       deciding group can leave, and selects after it.
     - ``same_ctx``, ``perf_dec``, ``unit-arith``
   * - P2
     - The result latency was stated inconsistently; at three cycles one
       summary would be too few.
     - high
     - The context stage reads in the acceptance cycle and results are
       usable two cycles later, so one group is unresolved; stated exactly.
     - ``unit-hevc`` (bin server at the stated latency), ``random``
   * - P3
     - Wavefronts combined with dependent slice segments ending inside a
       row need two snapshots.
     - high
     - No fix: the specification states the stream structures that one
       snapshot serves, as the architecture allows; listed as a known
       limitation.
     - ``wavefront`` (served structures)
   * - P4
     - The watchdog fired on a clean all-skip H.264 slice.
     - medium
     - The watchdog counts only cycles in which a residual block is walked.
     - ``err_watchdog``, ``stalls``
   * - P5
     - An overflowed encoder job could report a wrong byte count under a
       later error.
     - medium
     - Overflow does not abort; a later error takes the code and word 2 is
       then the bytes counted so far, as specified.
     - ``enc_capacity``, ``model-check``
   * - P6
     - A bus time-out was never reported because the job waited for the
       lost data.
     - medium
     - A time-out sets ``BUS_HANG`` at once and the job completes without
       waiting for the lost transaction.
     - ``err_bus_timeout``
   * - P7
     - A parser that kept sending turned a soft reset into a bus hang.
     - medium
     - The port stops accepting during the drain and only the bus drain is
       timed.
     - ``reset_soft_parser``, ``unit-job``
   * - P8
     - A ready head job that the parser never begins could not be retired.
     - medium
     - ``CTRL.ABORT`` retires a ready head job with ``NotRun``.
     - ``err_host_abort``, ``unit-job``
   * - P9
     - Equal tags let a not-run job shift the parser by one slice.
     - medium
     - The descriptor rule requires distinct tags among nearby jobs.
     - specification rule, no hardware check
   * - P10
     - ``NextIndex`` naming the first bin's own context lost a transition.
     - medium
     - Not allowed; walks use ``NextSame`` and the engine asserts it.
     - assertion in ``slp_arith_dec``, ``unit-arith``
   * - P11
     - A table load and a head job raced.
     - medium
     - A head job waits while a load runs.
     - ``err_tables``, ``unit-job``
   * - P12
     - AXI behaviour at the port was not specified.
     - medium
     - Bursts, IDs, limits, ordering and strobes are now specified.
     - AXI checks of the memory model in every top-level test, ``unit-axi``
   * - P13
     - 16-bit block and terminate counts wrap on large slices.
     - low
     - They saturate, as specified; the watchdog keeps a 32-bit count.
     - ``model-check``
   * - P14
     - A late write error contradicted the snapshot rule.
     - low
     - Snapshot validity is fixed when the job ends on the syntax port.
     - ``wavefront``, ``model-check``
   * - P15
     - The soft-reset interrupt could never fire because enables reset.
     - low
     - The bit is polled, as specified.
     - ``reset_soft``
   * - P16
     - The two documents disagreed on which read errors stop a job before
       it runs.
     - low
     - One rule: an error charged before the begin is accepted.
     - ``err_prefetch_slice``, ``err_prefetch_init``
   * - P17
     - A response already presented could not become ``RspAborted``.
     - low
     - Only requests not yet answered are aborted.
     - ``reset_soft_parser``
   * - P18
     - The default watchdog budget cannot enforce the corrupted-job bound
       by itself.
     - low
     - The bound rests on the error checks and the per-block bin limits;
       the corruption campaign measures it for every job.
     - ``corrupt``

Saved context sets
------------------

The change that moved stored context sets into memory (wavefront and
dependent-slice storage per job, restored through the initialization path)
was reviewed before its RTL by a reviewer who had no part in it and read
only the requirements and the changed sections of the interface and
microarchitecture documents. P3 and P14 above no longer apply, because the
engine keeps no snapshot of its own. The tests named here are top-level
tests on both variants.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A decoder parser learns that a segment ends only from
       end_of_slice_segment_flag, whose 1 ends the job, so it could not
       take the dependent-slice set at the end and had to take one before
       every flag.
     - high
     - ``save_end`` on a ``TermEndOfSlice`` request saves the set when the
       bin is 1, before the trailing check.
     - ``saved_wpp_dep``
   * - V2
     - A set at a 64-byte aligned address can cross a 4 KB boundary inside
       a burst.
     - high
     - Init and save addresses are 512-byte aligned, checked as
       ``ErrDesc``.
     - ``err_desc``, ``saved_wpp_dep``
   * - V3
     - The buffer counted as free once both bursts were issued, so a second
       snapshot could overwrite W data not yet sent.
     - medium
     - The buffer is free only after every W beat of the previous set has
       been sent.
     - ``saved_wpp_dep`` (both kinds at one point under W backpressure),
       ``unit-axi``
   * - V4
     - A job restoring a set whose writer failed or never took it decodes
       stale states with no error.
     - medium
     - Completion flags say which sets a job wrote, and the host rule for
       chained jobs is stated.
     - ``saved_write_error``, ``saved_notrun_between``
   * - V5
     - One address per kind per stream breaks a re-run, because a job may
       overwrite the set it started from.
     - medium
     - The lifetime of a set and the per-job addresses for re-runs are
       stated; reset leaves sets as they are.
     - specification rule, ``saved_reset``
   * - V6
     - Waiting for every earlier job to end took away the overlap of the
       next job's setup, and the stated delay left out one memory latency.
     - medium
     - The read waits only for pending snapshot writes and for the running
       job's enabled save address equal to the init address; the delays
       are restated.
     - ``saved_interleaved``, ``saved_raw_hazard``
   * - V7
     - A snapshot burst whose B never comes held every later saved-set job
       forever.
     - low
     - The bus timeout charges ``ErrBusTimeout`` to the writer and retires
       the burst.
     - ``unit-axi`` (a set whose B response never comes)
   * - V8
     - Two snapshots at one point cost more than twice one.
     - low
     - No fix: the cost (about 90 cycles) is stated, because it occurs at
       most once per row.
     - ``saved_wpp_dep`` (measured hold)

The review also asked for outcomes that verification needs, which the
interface document now gives: the response of an invalid or aborted
snapshot, the response after the copy completes, bit 7 and the unused
contexts of a set, when ``snap_pending`` rises and that a copy keeps the
engine busy, host aborts against a job waiting for its saved-set read,
descriptor checks of saved-set jobs, overlapping addresses and the job that
a late timeout is charged to.

Release review
--------------

Before release the RTL of both builds was reviewed against the interface and
microarchitecture specifications by a reviewer who had not written it. The
review worked cases through the RTL and reported each fault with its failing
case (RR, with RRS for a case it suspected without showing it). The stress
tests (ST) and the tests written from the specification for the review's
findings (RC) found four more. A finding fixed in two units has a row per
unit.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR1
     - The watchdog counted every cycle in which the port held a request or
       owed a response, so a long H.264 slice of skipped macroblocks, which
       has no residual block, ended in ``ErrWatchdog``.
     - high
     - ``wait_o`` of the port is high whenever no residual block is queued
       or being walked, and while a response is held by the parser.
     - ``wdog_skip_slice`` (both variants), ``err_watchdog``
   * - RR2
     - The terminate-bin count of completion word 6 wraps past 65,535
       instead of saturating.
     - spec deviation
     - Both engines hold the count at 65,535.
     - ``count_terminates``
   * - RR2
     - The residual block count of completion word 6 wrapped past 65535.
     - medium
     - The port's count saturates at 65535. The error unit takes a pulse
       per block (``block_o``), so the per-block watchdog budget goes on
       growing past the saturated count.
     - ``count_blocks`` (both variants)
   * - RR3
     - A slice whose rbsp_stop_one_bit is 0 ends ``RspEnded`` with no error.
     - spec deviation
     - The bit window keeps the last bit that the engine took, and the
       trailing check fails with ``ErrTrailing`` at the stop bit's byte when
       that bit is 0. Bit 0 of the engine's offset, which the review
       proposed, is not the stop bit after a bypass bin of 1 on an odd range.
     - ``err_stop_bit``, ``err_trailing``, ``corrupt``, ``unit-bits``
   * - RR4
     - The H.264 decoder walk withdraws a request that the engine has not
       taken in the cycle after its own error, before the abort.
     - spec deviation
     - A failed walk keeps its request on offer until the engine takes it or
       the abort comes, and issues nothing new. Its hold checks no longer
       exempt errors.
     - ``unit-avc`` (engine ready held low from the failing bins to the
       abort)
   * - RR5
     - A B error response registered in the cycle in which an R error beat
       was reported lowered BREADY for that cycle, although RREADY and
       BREADY are specified high out of reset.
     - medium
     - ``slp_axi`` reports a read and a write error of one cycle in two
       fields of its error report, and ``slp_job`` records the read error
       where both name one job. BREADY no longer depends on the reports.
     - ``axi_error_kinds`` (a read and a write error in one cycle, for two
       jobs and for one), the memory's check of RREADY and BREADY in every
       test, ``unit-axi``
   * - RR6
     - RREADY and BREADY stay high through the engine reset of a soft
       reset, while the specification said that the ports behave as during
       a pin reset.
     - low
     - Specification: the AXI4 manager is on the pin reset and idle after
       the drain, so no response can arrive. The Reset section gives every
       port's level in that reset and the cycle in which RREADY and BREADY
       rise after a pin reset.
     - ``reset_soft`` (outputs in the engine reset), the memory's check of
       RREADY and BREADY through every soft reset (``reset_soft_parser``,
       ``reset_phases``, ``saved_reset``)
   * - RR7
     - A ``NextIndex`` that names the first bin's context is decoded as
       ``NextSame`` with no assertion.
     - robustness
     - ``next_index_distinct`` asserts the rule for each outcome of bin A.
       The conversion stays as a guard.
     - every simulation (no test fires it), ``arith_wr`` proof
   * - RR8
     - The FIFO checked that a push into a full queue is dropped, which
       holds by construction, and nothing checked a pop of an empty queue,
       so an instance that pushes or pops without the handshake could lose
       an entry unseen.
     - low
     - The parameters ``PushUnchecked`` and ``PopUnchecked`` turn on
       assertions that every push finds room and every pop finds an entry.
       They are set at the five instances that rely on a bound instead of
       the handshake.
     - every test with assertions on (``unit-port``, ``unit-job``,
       ``unit-hevc``, ``unit-avc``, ``make top``); a copy with the
       own-result index queue of ``slp_port_dec`` cut to two entries fails
       ``unit-port`` on the new assertion
   * - RR9
     - The residual queue, the H.264 unit request, the payload of the
       port's bin request and the parser's request had no handshake check.
     - low
     - Hold and stability assertions at the port, with the abort, drain and
       job-state exceptions, and assumptions that the parser holds its
       request until it is taken. The payload check leaves out the fields
       that the engine ignores in a later bypass group.
     - ``unit-port``, every top-level test, ``make formal``
   * - RR10
     - ``slp_rst_sync`` and ``slp_ram_1p`` had no assertions.
     - low
     - ``slp_ram_1p`` takes the reset for its checks and asserts a known
       request, a known write enable and address, and an address below the
       depth. ``slp_rst_sync`` asserts a known clear and output and the
       reset in the cycle after a clear.
     - ``unit-nbr``, ``unit-avc``, ``unit-job``, ``make top``
   * - RR11
     - 173 paths run combinationally from an input port of a unit to one of
       its output ports. Five chains cross several units in one cycle, the
       longest from the engine's result through a walk's next request, the
       port's request mux and the context read back into the engine.
     - low
     - No change. The paths are the single-cycle request, result and
       ready returns that the two-bin-per-cycle schedule is built on, and
       the APB read path that answers without wait states. Unit layouts
       budget 30 % of the cycle at each port for them, and the whole-build
       layouts time every chain across the units at both corners.
     - ``make pnr`` (``pnr-build-dec``, ``pnr-build-enc``)
   * - RRS1
     - Suspected: the decoder's chain from the engine's result through the
       walk, the port's request mux and four 512-entry context reads may not
       fit the 3.0 ns cycle.
     - low
     - No change. Synthesis with ideal clocks forecasts this path at the
       slow corner; the routed whole decoder is the measure of the clock.
     - ``make synth-dec``, ``make pnr-build-dec``
   * - RRS2
     - ``slp_job_sets`` pairs saved-set B responses with sets in order.
       After a saved-set burst is reported by the bus timeout and never
       answers, the next B response is paired with it, so later write
       errors are charged to the wrong set kind and job.
     - low
     - No fix. Every AXI stream pairs its responses with its bursts in
       issue order and keeps a timed-out burst until it answers, so
       ``slp_axi`` charges that later response to the same wrong job, and a
       late response cannot be told from a lost one. The specification
       requires a pin reset after a bus timeout before later jobs are
       trusted, and the README's known issues describe the case.
     - specification rule (``ErrBusTimeout``), ``unit-axi`` (a set whose B
       response never comes)
   * - ST1
     - A ``SynAbort`` overtook the requests accepted before it. They and
       the abort itself were answered ``RspAborted``, and their bins and
       blocks were missing from the completion record.
     - high
     - A ``SynAbort`` waits until every earlier request has been answered,
       the walk has handed on its records and the decoder engine has read
       its initial bits. It then ends the job with ``ErrParserAbort`` and is
       answered ``RspOk``.
     - ``stress_parser_abort`` (both variants), ``err_parser_abort``,
       ``unit-port``
   * - ST2
     - A ``CTRL.ABORT`` that lands just after a residual block was answered
       ``RspOk`` drops the beats of that block still held by the walk, among
       them its header, while completion word 3 counts the header slot the
       record writer reserved. The record stream then has a hole where the
       block's header belongs.
     - high
     - The walks load a block's record beats only once its response is
       sent, and an abort no longer clears them: the H.264 walk's record
       output and the H.265 record queue are cleared only by a job start
       (the engine is idle then) and the engine reset. The job closes after
       the engine goes idle, so every beat of a block answered ``RspOk`` is
       written and counted.
     - ``stress_host_abort`` (decoder)
   * - ST3
     - A ``SynSnapshot`` that waited for the saved-set buffer under a stalled
       write channel was counted by the watchdog.
     - medium
     - The same ``wait_o`` change as RR1: no residual block is open while a
       snapshot waits.
     - ``stress_watchdog_hold`` (both variants)
   * - RC1
     - A read error on the first input burst of a job that is prepared and
       already offered to the syntax port, but not yet begun, left the
       offer standing. A later begin was answered ``RspOk`` and the job
       completed ``ErrAxiRead`` without ``NotRun``, and with no begin the
       job never completed.
     - high
     - ``slp_job_seq`` withdraws the offer in the cycle the error shows and
       retires the job with ``NotRun``. A begin that the port accepted in
       the cycle before still starts the job, which is aborted at once with
       the error.
     - ``err_prefetch_unbegun`` (both variants)

Rate-distortion cost engine plan
--------------------------------

The plan of ``slp_rdo`` was reviewed before its design by a reviewer who
had not written it, with the same method. Tests named here are top-level
tests of ``slp_rdo`` (``make rdo-ci``, listed in ``doc/rdo/verification.rst``)
unless a unit test or another target is named.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RD1
     - A one-bin candidate on a context was followed in the next cycle by a
       candidate on the same context. Forwarding keyed on the context alone
       gave the second candidate the first one's new state, and a late
       write after the roles rotated reached the next candidate's overlay.
     - high
     - Every group carries its candidate's overlay. Forwarding compares
       overlays and stops at a candidate's last group, and a write goes to
       the overlay its group carries.
     - ``rdo_rd1``, ``rdo_same_ctx``, ``unit-rdo_cost``, the ``rdo``
       proofs of ``make formal``
   * - RD2
     - A partition search committed the children of a split and could not
       undo it when the unsplit branch won.
     - high
     - Save requests write the base to memory and setups restore it. The
       search is a sequence of saves and loads, and decisions do not nest.
     - ``rdo_partition``, ``rdo_save_setup``
   * - RD3
     - One stray bin between two candidates made every later request drop
       until a pin reset, because nothing could close the open decision.
     - high
     - A begin, setup or save closes what is open with an error result.
       Other stray items are dropped one by one, counted and captured, so
       every begin gets one end result.
     - ``rdo_err_stray``, ``rdo_err_framing``, ``unit-rdo_port``, the
       ``rdo`` proofs of ``make formal``
   * - RD4
     - The unit item carried the left macroblock's bottom row, so a block 0
       coded_block_flag was costed on context 93 instead of 94.
     - medium
     - The left flags are the right column of the left macroblock, and the
       walk loads its left-column registers from the item.
     - ``rdo_avc_neighbors``, ``rdo-model-check``
   * - RD5
     - ``slp_rdo`` alone could not follow a wavefront, because it could not
       save the set after the second CTU of a row.
     - medium
     - The save request, in the saved-set layout of the CABAC block.
     - ``rdo_wavefront``, ``rdo_cross`` (sets exchanged with
       ``slp_cabac_enc`` in both directions)

Rate-distortion cost engine specification
-----------------------------------------

The project's specification of ``slp_rdo`` (``doc/rdo/``) changed the plan
in three places: an overlay is claimed at a candidate begin, so the begin of
the candidate after next waits while a comparison is open, the last group of
a candidate carries a flag instead of a separate end, and candidate and
decision data reach the pick unit on a side queue. A reviewer who had no
part in it read only the statement of work, the plan and the changed
specification before any RTL was written. Every fault below was fixed in
the specification. The reviewer also listed ten readings that two
designers could have built differently, and each was settled in the
interface specification (closing items always carried out, the 257th
candidate, ``RdoErrNoValid``, the result queue and a pending save, the
``last`` flag, bin counters of failed candidates, register events against
host writes, a timed-out table load, field checks of the setup, the order
of unit items).

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RS1
     - A committing decision, an empty decision without commit and a third
       decision followed each other. Only the decision right after a
       committing one was held, so the third was costed before the merge.
     - high
     - The port counts the committing decisions not yet merged and holds
       the first group of every decision while any is open.
     - ``rdo_commit_hold``
   * - RS2
     - Intra 4x4 decisions taken block by block inside one macroblock
       reloaded the walk from the unit item, which had no flags for the
       blocks already decided, so coded_block_flag was costed on the wrong
       context.
     - high
     - The unit item carries the macroblock's own coded_block_flags so far,
       and the walk loads them with the neighbor flags.
     - ``rdo_avc_own_flags``, ``unit-rdo_port``
   * - RS3
     - A record error late in a candidate's last block aborted the walk
       while the next candidate's first block was queued in it, so that
       block was lost and its candidate reported a rate too low.
     - high
     - A walk takes a block of the next candidate only once every block of
       the candidates before it has passed the walk's record checks (H.265)
       or been coded (H.264), and an abort waits for earlier candidates'
       blocks to leave the walk, so it never reaches another candidate.
     - ``rdo_walk_error_next``, ``rdo_err_record``
   * - RS4
     - A ``TABLE_LOAD`` write and a decision begin were taken in the same
       cycle, so the decision passed its tables check and was costed on
       rows being rebuilt.
     - medium
     - The port is not idle in a cycle where it takes an item, so the load
       is rejected with ``TABLE_ERROR``.
     - ``rdo_load_race``

Decoder done pulse
------------------

A fault found at the decoder's ports changed when the decoder walks pulse a
block's done. A reviewer who had no part in the change read the changed
specification before its RTL was written. The fault (W1) and each finding
that held are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A fully decoded H.265 block whose header was still in the record
       stage was answered ``RspAborted`` and left out of word 6 when the
       next block's first bins ran out of data, and its records were
       flushed.
     - high
     - The H.265 walk pulses done in the cycle after the block's last
       result and keeps the records of done blocks through an abort.
     - ``walk_done_cut``, ``walk_done_sweep``, ``unit-hevc``
   * - W2
     - An H.265 level out of range lost to an error in the bins of the next
       sub-block or block, which the walk had already issued.
     - high
     - A sub-block whose prefix ones and Rice parameter reach 17 holds every
       later request until its range check.
     - ``range_order_cut``, ``range_order_random``, ``unit-hevc``
   * - W3
     - An H.264 level out of range, reported a cycle after its sign, lost to
       an underrun of the next coefficient's prefix in the same cycle.
     - high
     - The next coefficient waits behind a level whose EG0 prefix has 14
       ones until its sign result.
     - ``range_order_cut``, ``unit-avc``
   * - W4
     - A done block whose records did not fit lost to an error of the next
       block's bins that came before its header reached the writer, so the
       job named the later block.
     - medium
     - Both decoder walks judge a block's records against the room left of
       the capacity when it ends and raise ``ErrRecordOverflow`` in place
       of its done.
     - ``record_overflow_sweep``, ``unit-hevc``

Requests answered by the port
-----------------------------

A second fault found at the decoder's ports changed when the port answers a
request that it completes without the engine. The same reviewer read that
change of the specification before its RTL was written. The fault (U1) and
each finding that held are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A ``SynUnit`` right behind the request that carries a failed
       initialization (too few bits, an offset of 510 or 511 at the start
       or after a ``SynRaw``) was answered ``RspOk``, because the port
       completed it when it was taken.
     - high
     - A unit is entered in the reorder buffer as held and completed once
       every entry ahead is complete, ``RspAborted`` if one of them was
       aborted. Units, snapshots, ``SynAbort`` and the port's ordered
       errors are taken only while the engine's ``init_wait_o`` is low.
     - ``unit_init_cut``, ``unit_init_offset``, ``unit_raw_reinit``,
       ``unit-port``, ``unit-arith``
   * - U2
     - A unit taken in the cycle of ``job_start_i`` or behind a
       re-initializing ``SynRaw`` that the engine had not yet taken found
       ``init_wait_o`` still low.
     - high
     - The port takes no request in the cycle of ``job_start_i`` and moves
       past an engine request only once the engine has taken it.
     - ``unit_init_offset``, ``unit_raw_reinit``
   * - U3
     - A unit behind a block that failed its record check, or behind a
       ``TermMustEnd`` of 0, could be completed before the abort arrived.
     - high
     - Such entries ahead are aborted in the cycle of their outcome, so the
       held unit follows them; after a failed check every later unit is
       entered aborted.
     - ``unit_cut_random``
   * - U4
     - In the encoder an H.265 unit behind a block whose record failed was
       answered ``RspOk``.
     - medium
     - The encoder shares the held entries of the reorder buffer.
     - ``unit_record_cut``, ``unit_cut_random``
   * - U5
     - A residual request charged with a failed initialization was counted
       in word 6 when the walk already held it at the abort and not
       otherwise, so the count depended on the parser's timing.
     - medium
     - The error belongs to no block, so the request is not counted. The
       engine reports ``init_fail_o`` and the port leaves the block out.
     - ``unit_init_offset``, ``unit-arith``
