Coverage
========

Line and branch coverage of the RTL is measured with Verilator over the
top-level testbench of each shipped variant and over every unit testbench. The
simulator that runs the rest of the tests counts no line or branch coverage,
so Verilator runs the same tests again for this purpose. The data of all runs
is merged, points of the testbench are dropped, the exclusions below are
applied, and the result must reach 90 % of the line points and 90 % of the
branch points in every unit and in the whole RTL. The cover points of the test
plan (see the verification reference) must all be reached as well.

Running
-------

``make coverage`` builds, runs and reports in one step. ``dv/coverage.mk`` holds
its rules and is included by the top-level Makefile after ``dv/tb.mk``, whose
file lists and test lists it reuses.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Action
   * - top-level builds
     - ``tb_top`` with ``-f rtl/slp_cabac_<variant>.f`` for each variant, as
       in the top-level target, with ``--coverage-line --coverage-user``
   * - unit builds
     - every ``dv/unit/<unit>/files.f`` with top ``tb_<unit>``
   * - top-level runs
     - every test of ``TB_TESTS_dec`` and ``TB_TESTS_enc`` on ``TB_SEED``,
       from random register values (``+verilator+rand+reset+2``)
   * - unit runs
     - each unit testbench once, from zero as in the unit target, because
       some of them wait on flags that are not yet set at time zero
   * - report
     - ``dv/coverage/cov_report.py`` merges the data, applies the
       exclusions, prints the figures and checks the targets
   * - annotation
     - ``verilator_coverage --annotate`` writes every RTL file with its
       counts

``dv/coverage/scope.vlt`` switches coverage off for ``dv/``, which keeps the
testbench and the model out of the data and speeds up the runs. Covergroups of
the testbench still record. The models are compiled with ``-O0``
(``COV_CXX_OPT``), because the top-level testbench takes about 15 minutes to
compile at the default level while all its runs together take a few minutes.

.. list-table:: Outputs below ``$(BUILD)/coverage``
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``top-<variant>/<test>.res``, ``.log``, ``.dat``
     - result line, log and coverage data of one top-level run
   * - ``unit-<unit>/tb_<unit>.res``, ``.log``, ``.dat``
     - the same for one unit run
   * - ``report.txt``
     - figures, cover points, every uncovered point with its source line,
       every excluded point with its count and reason, and the failures
   * - ``rtl.dat``
     - merged data of the RTL, one record per point
   * - ``annotated/``
     - every RTL file annotated with its counts per point

The target fails on any of these:

- a build that fails, or a run without its own ``PASS`` line, a zero exit or
  coverage data (a crash or a time-out counts as a failure)
- a line in a coverage file or a ``cover:`` line of a log that does not parse
- an exclusion without a reason, whose line is not found, is found more than
  once, or excludes no point
- a module file in ``rtl/`` that no coverage build reads
- a unit or the total below 90 % in lines or in branches
- a cover point of the test plan, a cover property of the RTL or a covergroup
  bin of the testbench that is not reached and not listed in
  ``dv/coverage/known_misses.txt``
- a line of that file without a reason, or one that names no cover point,
  property or bin of the run
- top-level runs started from zero (``COV_RAND_RESET=0``), a setting that only
  serves to measure a build that fails from a random start

Points
------

A Verilator line point is a block of statements (an ``always`` body, an arm
of ``if`` or ``else``, a case item). A branch point is one arm of an ``if``
or of a conditional operator. Each point is identified by file, line, column,
type and name. The counts of one point are added over every run and every
instance, so a point counts as covered if any test in any build reaches it.
A unit is a folder of ``rtl/`` (``rtl/job/`` is ``job``, and so on).

Packages with only types and constants, modules made only of continuous
assignments and generate branches that no build elaborates have no points.
The report lists the files that were built but recorded no point.

Note that Verilator 5.052 never counts an arm whose only statement is a
``return``. A four-line module shows it: a pointer that wraps six times in 20
calls reads 0 on the wrap arm and 14 on the other. Such arms in functions are
excluded below. Writing the result to a variable instead of returning from the
arm would make them countable.

Functional coverage
-------------------

The covergroups of the testbench are listed in the verification reference
under Cover points. Verilator records them with ``--coverage-user`` although
``scope.vlt`` switches the testbench's line coverage off. It keeps plain
crosses only, so every cross is written without ``binsof`` and a value that
must not meet another is folded into one coverpoint (the H.264 category and
component). ``get_coverage()`` returns 0 under Verilator, so the figures are
read from the coverage data, never from the testbench.

The report names each covergroup bin by its build and hierarchy
(``dec cg_reset.kind_phase.soft_reset_x_running``) and counts it over the
runs of that build only, so each variant must reach its own bins. Each cover
property of the RTL is named by its module and label
(``slp_arith_enc.cover_same_pair``) and counted over both builds and the unit
testbenches. ``report.txt`` lists every bin and property with its count.

A miss that may stand is listed in ``dv/coverage/known_misses.txt`` as its
name, a tab and the reason. The report shows it as ``KNOWN``, and it shows a
listed name that is now reached as ``NOTE`` so that the line can be removed.

Exclusions
----------

Exclusions are kept in ``dv/coverage/<unit>.excl``, one line per excluded
source line:

.. code-block:: text

   # reason, one or more comment lines directly above the entries it covers
   <file>[#n] <kind> <source line>

The source line is compared after collapsing white space, and ``#n`` picks its
n-th occurrence where it occurs more than once. A kind of ``line``,
``branch``, ``if``, ``else`` or ``cover`` excludes the points of that kind on
the line. ``region`` excludes every point from the line to the next
```endif``, and ``file`` excludes a whole file.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Excluded
     - Reason
   * - ``rtl/common/model/fakeram7_256x32.sv``, whole file
     - simulation model of the PDK's RAM macro, which the netlist uses
       instead
   * - ``default`` arms of the state cases in ``slp_job_fetch``
       (``nx_state_q``, ``tbl_state_q``), ``slp_job_seq`` (``cw_state_q``),
       ``slp_job_srst``, ``slp_hevc_enc_read`` (``state_q``) and
       ``slp_hevc_enc_emit`` (``builder_q``)
     - each case lists every member of its enum, and the register is reset
       asynchronously and only assigned members
   * - ``slp_axi``, the ```ifndef SYNTHESIS`` block
     - W burst bookkeeping for the simulator's own checks, not synthesized
   * - ``slp_hevc_dec_res``, the ``ErrLastPos`` check
     - the last position prefix is truncated unary with cMax
       (log2 size << 1) - 1 and its suffix has a fixed length, so no
       bitstream codes a position outside the block
   * - return arms: ``slp_fifo`` pointer wrap, ``slp_hevc_pkg``
       (``raster4``, ``next_mode``, ``rem_base``, ``rem_step``,
       ``last_prefix``), ``slp_hevc_dec_res`` (``last_coord``),
       ``slp_job_seq`` (``slot_event``)
     - never counted by Verilator 5.052, see above

Measured results
----------------

``make coverage`` was run within ``make ci`` on commit 373036c with
``TB_SEED=1``. All of its 124 runs passed (59 top-level tests of the
decoder, 56 of the encoder and nine unit testbenches). The line and branch
figures meet the target, every cover property of the RTL and every
covergroup bin is reached, and the one test-plan point that is not reached
is listed with the proof that it cannot be.

.. list-table:: Line and branch coverage of the RTL, after exclusions
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Unit
     - Line points
     - Lines
     - Branch points
     - Branches
   * - arith
     - 193/193
     - 100.0 %
     - 387/392
     - 98.7 %
   * - avc
     - 132/133
     - 99.2 %
     - 255/264
     - 96.6 %
   * - bits
     - 55/55
     - 100.0 %
     - 83/86
     - 96.5 %
   * - common
     - 15/15
     - 100.0 %
     - 21/23
     - 91.3 %
   * - ctx
     - 17/17
     - 100.0 %
     - 20/20
     - 100.0 %
   * - err
     - 17/17
     - 100.0 %
     - 14/14
     - 100.0 %
   * - hevc
     - 375/380
     - 98.7 %
     - 499/503
     - 99.2 %
   * - job
     - 226/229
     - 98.7 %
     - 393/400
     - 98.2 %
   * - nbr
     - 10/10
     - 100.0 %
     - 20/20
     - 100.0 %
   * - top
     - 1/1
     - 100.0 %
     - 4/4
     - 100.0 %
   * - total
     - 1041/1050
     - 99.1 %
     - 1696/1726
     - 98.3 %

.. list-table:: Cover properties of the RTL
   :header-rows: 1
   :widths: 60 40

   * - Property
     - Count
   * - ``slp_arith_ctx_dec.cover_forward_one_ctx``
     - 284,081
   * - ``slp_arith_ctx_dec.cover_next_same``
     - 314,787
   * - ``slp_arith_dec.cover_window_empty_wait``
     - 12
   * - ``slp_arith_enc.cover_forward_one_ctx``
     - 222,458
   * - ``slp_arith_enc.cover_same_pair``
     - 257,773
   * - ``slp_arith_out_enc.cover_carry_long_run``
     - 60
   * - ``slp_arith_out_enc.cover_run_past_word``
     - 1,322
   * - ``slp_core.init_beat_during_job``
     - 31,001
   * - ``slp_core.init_during_job``
     - 1,002
   * - ``slp_job_seq.cmpl_ring_full_waiting``
     - 10

The covergroups hold 789 bins over both variants, and every one is reached.
``report.txt`` gives the count of every bin.

.. list-table:: Cover points of the test plan
   :header-rows: 1
   :widths: 40 35 25

   * - Cover point
     - Reached
     - Result
   * - eight reads and eight writes outstanding
     - 8 reads and 8 writes in each variant
     - hit
   * - R beats of different IDs interleaved
     - 7,220 beats
     - hit
   * - read and write error responses
     - 41 read, 26 write
     - hit
   * - responses ``RspOk``, ``RspAborted``, ``RspEnded``
     - 65,879, 3,530 and 1,154
     - hit
   * - two context writes in a cycle, and two on one context
     - 422,576 cycles with two writes, none on one context
     - unreachable, proved by ``arith_wr`` (``make formal``), listed
   * - every completion code except ``ErrLastPos``
     - all
     - hit

Uncovered points
----------------

These are the points left after exclusions on commit 66a5566, with the test
that could reach each, and with that commit's line numbers. The list of the
latest run is in ``report.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Point
     - What it is
     - Test that could reach it
   * - ``slp_job_seq.sv:244``, then arm
     - the prepared job starts with an error from its fetch
       (``nx_err_i``)
     - ``err_desc`` or ``err_prefetch_slice`` with the bad job queued
       behind a running job
   * - ``slp_job_fetch.sv:156``, then arm
     - a write error response charged to the job being fetched
     - ``err_late_write`` with the late error landing while the next job is
       still in fetch
   * - ``slp_job_fetch.sv:211`` and ``:324``, else arms
     - descriptor and table read commands held by the AXI master
     - ``ring`` or ``all_coded`` with eight reads outstanding when the next
       descriptor or a table load is due
   * - ``slp_port_dec.sv:345``, ``:372``, ``slp_port_enc.sv:341``, ``:375``,
       else arms
     - a request that waits because the response reorder buffer is full
     - ``stalls`` with ``syn_rsp_ready_i`` held low for longer runs
   * - ``slp_port_dec.sv:305``, then arm
     - a begin answered ``RspAborted`` because a drain is in progress
     - ``reset_soft_parser`` with a begin waiting when the soft reset starts
   * - ``slp_hevc_dec_res.sv:310``, line
     - the empty ``default`` of the descriptor case, taken by
       ``DescGt1`` and ``DescGt2``
     - none so far: either those descriptors never reach this case and the
       arm can be excluded, or a test is missing (unit owner to check)
   * - ``slp_hevc_dec_req.sv:404``, then arm
     - ``PhRemExact`` taking its group from the first stage (``use_s1``)
     - ``same_ctx`` or ``escape`` with remaining levels in back-to-back
       sub-blocks
   * - ``slp_hevc_enc.sv:158``, line, and ``slp_avc_enc.sv:193``, then arm
     - a record stream that ends inside a block (``ErrRecordUnderrun``) in
       each encoder walk
     - ``enc_record_errors`` with a stream cut after a header of each
       standard
   * - ``slp_hevc_enc_emit.sv:529``, else arm
     - the bypass phase with no bins buffered or none left in the segment
     - ``enc_random`` or ``hevc_sizes`` with the emitter ahead of the
       preparation stage
   * - ``slp_arith_code_enc.sv:202``, then arm
     - flush whose renormalized low has its top bit set
     - ``long_outstanding`` with a slice that ends on a carry
   * - ``slp_arith_rows.sv:80``, else arm
     - a table beat taken after the beats the engine keeps
       (``TableUsedBeats``)
     - a table image longer than the used part, in ``err_tables`` or the
       arithmetic unit test
   * - ``slp_avc_cbf.sv:189``, then arm
     - the first macroblock of a job with its above neighbour available
     - ``avc_widths`` with a slice that starts below the first row
   * - ``slp_avc_cbf.sv:206`` and ``:213``
     - a neighbour read dropped or aborted in flight
     - ``err_parser_abort`` or ``err_host_abort`` during an H.264 job
   * - ``slp_avc_cbf.sv:210``, else arm
     - ``MbWait`` without a response in the same cycle
     - possibly unreachable, because the line buffer always answers one
       cycle after it takes a read (unit owner to check)
   * - ``slp_avc_dec.sv:381``, then arm
     - a ``coeff_abs_level_minus1`` prefix that reaches its maximum and
       goes on to the unary suffix
     - ``escape`` in the decoder (H.264 blocks)
   * - ``slp_bits_enc.sv:119``, else arm
     - a third zero byte with the zero count already at two
     - possibly unreachable, because a 03 is inserted before it (unit owner
       to check)
   * - ``slp_job_seq.sv:250``, else arm
     - saturation of the 32-bit running-cycle count
     - needs 2^32 cycles of one job, out of reach in simulation

Rate-distortion engine
----------------------

``make coverage`` also builds the ``slp_rdo`` testbench (``tb_rdo``) with the
file list, include folders and test files of ``dv/rdo.mk``, and runs every
test of ``RDO_TESTS`` on ``RDO_SEED`` from random register values, with
``RDO_ARGS_<test>`` as in the simulator. The build adds two files:
``formal/rdo/slp_rdo_props_bind.sv``, the concurrent form of the ``rdo``
proofs, and ``dv/coverage/slp_rdo_cov.sv``, a probe bound into ``slp_rdo``
whose covergroups hold the cover points of the test plan. The cross-block
test ``rdo_cross`` has its own top level (``tb_rdo_cross``) and is built
apart with the property file only, so that its build holds no covergroup
that its single test cannot reach. The unit tests ``dv/unit/rdo_*`` are
units like the others and are built and run by the unit rules. The results
are ``top-rdo/<test>``, ``top-rdo_cross/rdo_cross`` and
``unit-rdo_<unit>/tb_rdo_<unit>`` below ``$(BUILD)/coverage``. ``rtl/rdo`` is
reported as unit ``rdo``, and the walks that ``slp_rdo`` instantiates count
towards ``avc`` and ``hevc`` together with the CABAC runs.

The probe follows the framing of the request stream as the interface
specification gives it and samples these covergroups.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point of the test plan
     - Bins
   * - framing states and every transition between them by every item that
       can cause it, and every item op inside and outside decisions and
       candidates
     - ``cg_rdo_framing``: the framing state (idle, decision, candidate)
       crossed with the op of every item taken, ops 12 to 15 as one bin
       (39 bins)
   * - every status code of a setup, save, candidate and decision result
     - ``cg_rdo_setup_status``, ``cg_rdo_save_status``,
       ``cg_rdo_candidate_status`` and ``cg_rdo_decision_status``, one bin
       for each status that the specification gives the result kind
       (6, 5, 10 and 6 bins)
   * - all three overlays claimed, and a candidate begin that waits for an
       overlay
     - ``cg_rdo_events``: ``all_overlays_claimed``,
       ``candidate_waits_for_overlay`` (the port's own wait, whatever the
       stall cause it reports)
   * - a committed merge, and a commit withheld by an error
     - ``committed_merge``, ``commit_withheld`` (a committing decision
       compared with a status other than ``RdoOk``)
   * - a save and then a setup on one address
     - ``save_then_setup_same_address`` (a setup from a saved set at the
       address of the last save)
   * - result backpressure with the result queue full
     - ``results_held_queue_full`` (the pick unit's result queue full while
       a result is held)
   * - a bus timeout on a read and on a write
     - ``bus_timeout_read``, ``bus_timeout_write`` (the memory unit's read
       and write timers expire)
   * - the 257th candidate begin of a decision
     - ``candidate_257``

The tests print a ``cover:`` line of their own, whose format the report
checks. No exclusion applies to ``rtl/rdo``.

Measured on the tree of commit 3ce8c86 with ``RDO_SEED=1``, over the 32
top-level tests of ``tb_rdo``, the cross-block test and the five ``rdo`` unit
testbenches, all passing. The CABAC runs were not part of this measurement.

.. list-table:: Line and branch coverage of ``rtl/rdo``
   :header-rows: 1
   :widths: 25 25 25 25

   * - Line points
     - Lines
     - Branch points
     - Branches
   * - 237/244
     - 97.1 %
     - 365/366
     - 99.7 %

All 91 bins of the probe are reached, and so are the nine cover properties
of ``slp_rdo_cost`` and ``slp_rdo_pick``. The points left are these.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - What it is
   * - ``slp_rdo_cost``, ``default`` of the group kind case
     - a raw group, which the port never sends (``no_raw_group``)
   * - ``slp_rdo_mem``, ``default`` of the front state case
     - the case lists every state of its enum and the register is reset
   * - ``slp_rdo_mem``, the two ``hang_now`` arms of ``FrontWait``
     - a setup that waits for the write responses of an earlier save when
       that save's write times out, a case that ``rdo_err_bus_timeout``
       could reach with a setup queued behind its save
   * - ``slp_rdo_port``, the four return arms of ``walk_status``
     - never counted by Verilator 5.052 (see Points), reached by
       ``rdo_err_record``

The report also flags the CABAC cover points and modules as missing in a run
limited to ``slp_rdo``, so that run alone does not pass. The full ``make
coverage`` runs both.

Not run
-------

The simulator's runs of the same tests count no coverage and are not part of
this target. The decoder's corruption campaign runs 100 of its 1,000 slices,
as in the regular list. Every run uses seed 1 only. Toggle and expression
coverage are not measured.
