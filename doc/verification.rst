Verification
============

The top-level testbench runs either variant of the engine against bus
functional models and checks every output against the reference model
(``slp_model_pkg``, see the model reference). It is module-based
SystemVerilog with tasks, queues, classes and one DPI-C file, and runs in the
simulator and in Verilator 5.052. Expected values come from the model only.
The testbench never reads a value from the design to predict another.

Testbench
---------

``tb_top`` instantiates ``slp_cabac_dec``, or ``slp_cabac_enc`` when
``SLP_ENC`` is defined, and the models below. A test is chosen with
``+TEST=<name>`` and seeded with ``+SEED=<n>``. Every random draw of the
testbench and the model comes from their own seeded generators, so a seed
gives the same stimulus in both simulators. A test ends with ``PASS <name>``
or ``FAIL <name>: <first error>`` and a nonzero exit on failure. A cycle
limit (``+CYCLES``, 4,000,000 by default) ends a hung test with a failure.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Role
   * - ``slp_tb_axi_mem``
     - AXI4 memory: sparse byte store, read and write latency drawn per
       burst (up to 100 cycles in the tests), random ready on AR, AW and W,
       random gaps on R and B, R beats of different IDs interleaved, per
       range SLVERR or DECERR, extra latency or no answer at all. Per ID it
       can hold B responses back and write a burst's data only when its B
       response is sent. Each of the five channels can be stalled for
       stretches of a given length that start at random, or held by the
       test (ready low on AR, AW and W, no new beat on R and B). When a test
       asks for it, the first error beat of a read burst and an error B
       response wait for each other (up to 20,000 cycles) and are presented
       in the same cycle. It resets with the interconnect reset. It checks
       burst length, size, type and the 4 KB boundary, WLAST, full strobes
       outside slice-byte writes, valid and payload held until ready, RREADY
       and BREADY high in every cycle from the third after its reset (soft
       resets included), eight reads and eight writes outstanding at most,
       that every written byte lies in a buffer that the current test
       allows, and that no saved-set read (ID 1 outside the table image) is
       issued while a saved-set write (ID 11) lacks its B response. A set
       read is judged in the first cycle of ARVALID of its first burst, when
       the engine issues it.
   * - ``slp_tb_apb_host``
     - APB4 requester with ``read`` and ``write`` tasks. It checks the setup
       and access phases, known ``prdata`` and ``pslverr``, and no wait
       states outside reset.
   * - ``slp_tb_syn_driver``
     - plays job scripts on the syntax port with random request gaps and
       random ``syn_rsp_ready_i``, and checks each response in order
       against the model: operation, status, bin values, ``cbf`` and
       sub-block count. Damaged jobs are checked leniently: any status, but
       only ``RspAborted`` after an abort or an end. Jobs that a host abort
       may hit are checked exactly until their first ``RspAborted`` and must
       be aborted after it. Requests and responses can be held back for
       stretches, like the bus channels. It can record the cycles in which
       each request was accepted and answered, and each status.
   * - ``slp_tb_env``
     - host: programs the registers, loads the table image, writes
       descriptors and buffers, reads the completion ring and runs the
       scoreboard.
   * - ``slp_tb_ctx_probe``
     - bound into the top level. It follows the active context bank through
       its write port (``ctx_wr``), starting at each job's expected initial
       states, checks every read of the bank against it and compares the
       bank with the model after every block and at the end of each job.
   * - ``slp_tb_stall_probe``
     - bound into the top level; counts the cycles of each cause of
       ``stall_cause`` and asserts in every cycle that exactly one cause is
       high while ``job_active`` is high, and none otherwise.
   * - ``slp_tb_cov``, ``slp_tb_cov_probe``
     - the covergroups of the test plan (see Cover points); the probe is
       bound into the top level only where the design is RTL
       (``SLP_GATES`` undefined), like the stall probe.
   * - ``slp_regs_dpi.c``
     - compiles the software register header and returns its names and
       values to ``regs_header``.

The scoreboard compares, for every job checked exactly, the completion
record (tag, code, flags, stream and record bytes, regular, bypass and
terminate bins, blocks, the error position of a failed job and the two
saved-set flags), the decoder's record stream beat by beat with the rest of
the buffer left untouched, the encoder's slice bytes, every syntax response,
the context bank after every block, and every saved set that the job wrote
with OKAY responses, byte for byte at its address, against the model's bank
at the snapshot. A job that the model expects to fail is checked for
its code and ``NotRun`` flag. In ``enc_random`` the model also decodes the
design's bytes, which must give back the input blocks.

The probe connects to the nets of the top level that carry the context store
ports of the microarchitecture (``ctx_rd``, ``ctx_state``, ``ctx_wr``,
``job_start``, ``job_cfg``, ``job_active``) and the walks' ``done_valid``
outputs. Because the design may forward a state between groups on one
context without writing it each time, the order of writes is not checked,
only the set of contexts that change and the bank after each block.

Runs start from random register contents: Verilator builds with
``--x-initial unique`` and runs with ``+verilator+rand+reset+2``, and the
simulator runs the design part in two states from a seeded random start.
Assertions are on in both.

Running the tests
-----------------

``dv/tb.mk`` is included by the top-level Makefile.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Action
   * - ``make top``
     - both variants in the simulator and in Verilator, every test of each
       variant's list; results in ``build/tb/<sim>-<variant>/<test>.res``
   * - ``make top-sim``, ``make top-vl``
     - the same in one simulator
   * - ``make corrupt``
     - the whole corruption campaign of 1,000 slices in the simulator; the
       regular list runs 100 of them
   * - ``make planted``
     - the deliberate test bugs below
   * - ``TB_SEED=<n>``
     - another seed for every run

A run that ends without its own ``PASS`` line, including a missing tool, a
crash or a time-out (``TB_TIME_LIMIT``, 900 s), counts as a failure.
A failing run listed in ``dv/tests/known_failures.txt`` with its reason is
reported as known and does not fail the summary, and a listed run that
passes is reported so that its line can be removed.

Tests
-----

Tests whose name carries no variant run on both builds. On the encoder the
same scripts are coded from the model's records instead of decoded from its
bytes.

.. list-table:: Functional tests
   :header-rows: 1
   :widths: 18 57 25

   * - Test
     - What it checks
     - Covers
   * - ``smoke``
     - the ID register, a table load and one short job of each standard
     - use cases 1 and 3
   * - ``regs``
     - reset values, writable fields, reserved bits, read-only registers,
       W1S and W1C bits, the 16-descriptor limit of ``DESC_TAIL``, a
       ``CMPL_TAIL`` ahead of the head ignored, ``pslverr`` on unlisted
       offsets
     - registers of the interface specification
   * - ``regs_header``
     - every offset, field, identity and error code of the software
       register header equals ``slp_pkg``
     - register header
   * - ``random``
     - 30 random jobs mixing both standards, every block size, non-residual
       bins, bypass groups, unit requests, PCM paths and snapshots, under
       random bus and port timing
     - use case 1, R2
   * - ``thesis``
     - the Ghent thesis's EG0 and UEG0 tables through the model's
       binarizers, its initial states against the image, its worked 4x4
       example and the UEG0 rows coded in a job, and the order of the
       example's significance map contexts against its table B.11
     - use case 1
   * - ``avc_ctx``
     - every H.264 category with its last coefficient at every list
       position, frame and field; no context outside the standard's
       ctxBlockCatOffset ranges changes
     - R5
   * - ``hevc_sizes``
     - every H.265 size, component and scan, with and without sign hiding
       and transquant bypass
     - use case 1
   * - ``sign_hiding``
     - first and last significant positions three and four apart in every
       size and scan
     - corner case
   * - ``last_final``
     - 32x32 blocks with the last coefficient at the final scan position in
       every component and scan
     - corner case
   * - ``escape``
     - the longest legal escape of both standards (-32768 and 32767)
     - corner case
   * - ``same_ctx``
     - dense sub-blocks whose significance flags share one context,
       greater-than-1 runs at greater1Ctx 0 and 3, the 32x32 last prefix
     - R1
   * - ``all_coded``
     - 32x32 and 16x16 blocks with every sub-block coded under 60 to 100
       cycle B latency and 30% write readiness
     - R4
   * - ``ring``
     - 24 back-to-back jobs on a fast bus, 16 descriptors queued while
       disabled with a 17th tail write ignored, a full completion ring that
       holds the 17th job, ``JOB_COUNT``
     - queue of 16 jobs
   * - ``wavefront``
     - wavefront rows restoring the row above, dependent segments saved
       with ``save_end``, a set restored after its writer completed and
       again two jobs later, a set left by a writer that failed after its
       snapshot, and a set that the host wrote with bit 7 set in some bytes
     - R3
   * - ``avc_widths``
     - H.264 pictures 1, 2, 3 and 45 macroblocks wide cut into slices that
       start in mid-row, with skipped and I_PCM macroblocks
     - R14
   * - ``terminate_pcm``
     - end_of_slice bins of 0 in mid-slice and of 1 ending the job, I_PCM
       and pcm_flag bins of 0 and 1, raw samples and re-initialization
     - R2
   * - ``stalls``
     - clean jobs under 60 to 100 cycle latency, 25% bus readiness, long
       parser gaps and 15% response readiness finish exactly, so neither
       the watchdog nor the bus timeout fires
     - R10
   * - ``long_outstanding``
     - bypass runs chosen to build outstanding-bit runs of about 40, 300 and
       1,500 bits, each closed by a carry
     - corner case
   * - ``perf_dec``, ``perf_enc``
     - 16 back-to-back H.265 jobs of 6 to 20 16x16 and 32x32 blocks at QP
       22 statistics with 100-cycle memory latency; bins from the
       completion records over the cycles from the first begin to the last
       end must reach 1.4 (decoder) or 1.8 (encoder) per cycle; the stall
       causes must add up to the cycles of the completion records
     - use case 4, R12
   * - ``perf_avc_dec``, ``perf_avc_enc``
     - 12 back-to-back H.264 slices of 2 to 6 coded 4:2:0 macroblocks with
       every block of categories 0 to 4 present, dense coefficients and
       levels of a low QP, at 100-cycle memory latency; every job must match
       the model exactly, and the bins per cycle are printed without a target
     - use case 4
   * - ``enc_random``
     - encoder bytes, responses, counts and contexts of 30 random jobs, and
       the model decodes the design's bytes back to the input blocks
     - use case 3
   * - ``enc_roundtrip``
     - the decoder's records of a slice, coded again, give the original
       bytes
     - use case 3
   * - ``enc_capacity``
     - a slice that fills its capacity exactly, one that ends at a 4 KB
       boundary, overflow by one byte and in mid-slice with the exact bytes
       needed and the error at the capacity plus one
     - use case 3, corner case
   * - ``escape_lengths``
     - lone H.265 levels whose remainders code every prefix length from 0
       to 17 at Rice parameter 0, and lone H.264 levels of 14 + 2^k whose
       EG0 suffix prefixes run from 0 to 14
     - cover points, corner case
   * - ``avc_dc_neighbors``
     - nine Intra16x16 macroblocks of a picture three wide whose luma DC
       blocks are coded in a pattern that gives every pair of left and above
       neighbor states
     - cover points
   * - ``cmpl_ring_full``
     - 17 short jobs back to back while the host leaves the completion ring
       full, then the ring drained; every job exact
     - queue of 16 jobs, cover points
   * - ``hevc_shapes``
     - every H.265 size, component and scan with sign data hiding and no
       transquant bypass
     - cover points
   * - ``axi_error_kinds``
     - SLVERR and then DECERR on a running job's input and output, on a
       descriptor, on the table header, on a completion record and on a
       saved set, each followed by an exact job; then a read error and a
       write error presented in one cycle, once for the running job's output
       and the prefetched job's initial states and once for the input and
       output of one job, which records ``ErrAxiRead``
     - cover points, ``ErrAxiRead``, ``ErrAxiWrite``, R8
   * - ``enc_term_value``
     - encoder only: 16 jobs ending in a must-end terminate request of 0,
       one in each ring position, then an exact job
     - ``ErrTermValue``, cover points
   * - ``bursts_rd``
     - 16 short H.265 jobs whose input starts one beat below a 4 KB
       boundary, read 1,500 cycles late while other reads take 100 cycles;
       a bus monitor of the test requires exactly eight read bursts in
       flight at the most, and asserts that there are never more
     - eight bursts in flight
   * - ``bursts_wr``
     - 16 jobs with B responses 3,000 cycles late (short ones in the
       decoder, and in the encoder three-block ones that write both saved
       sets at their end); exactly eight write bursts in flight at the most,
       and never more
     - eight bursts in flight
   * - ``count_blocks``
     - an H.264 slice of 2,521 inter macroblocks whose 26 blocks each are a
       coded_block_flag of 0 (65,546 blocks), then a slice whose first luma
       block after the 65,536th fails (``ErrLevelRange`` in the decoder, a
       wrong block tag and ``ErrRecordField`` in the encoder); the block
       count of word 6 is 65535 in both, and the decoder's error position
       equals the model's
     - completion record
   * - ``count_terminates``
     - an H.265 slice of 65,540 CTUs, each ended by an
       end_of_slice_segment_flag; the terminate count of word 6 is 65535.
       The watchdog budget is raised so that only the counts are judged
     - completion record

.. list-table:: Error and containment tests
   :header-rows: 1
   :widths: 18 57 25

   * - Test
     - What it checks
     - Covers
   * - ``err_arith_range``
     - initial offsets of 511 and 510 and a re-initialization after PCM
       samples reading 511; code and error position
     - ``ErrArithRange``
   * - ``err_egk_prefix``
     - a level of magnitude 70,000 in each standard, whose prefix is one
       longer than the legal limit
     - ``ErrEgkPrefix``
   * - ``err_level_range``
     - -32769 and 32768 with legal prefixes in each standard
     - ``ErrLevelRange``
   * - ``err_underrun``
     - slices cut short of the final terminate bin
     - ``ErrSliceUnderrun``
   * - ``err_trailing``
     - a stray byte after the slice and a set alignment bit; padding with
       cabac_zero_words must pass
     - ``ErrTrailing``
   * - ``err_stop_bit``
     - decoder only: five slices of each standard, ended by ``TermMustEnd`` and by
       ``TermEndOfSlice``, with the rbsp_stop_one_bit cleared, each followed
       by a clean job; code and error position from the model, and the
       numbers of ``RspEnded`` and ``RspAborted`` responses equal the model's
     - ``ErrTrailing``
   * - ``err_term_value``
     - a ``TermMustEnd`` bin that decodes 0
     - ``ErrTermValue``, R7
   * - ``err_record_overflow``
     - a record capacity of about half the stream
     - ``ErrRecordOverflow``
   * - ``err_axi_read``
     - DECERR or SLVERR on the input of a running job, on a descriptor and
       on the table header (tables invalid until reloaded)
     - ``ErrAxiRead``
   * - ``err_axi_write``
     - SLVERR and DECERR on output data
     - ``ErrAxiWrite``
   * - ``err_watchdog``
     - a 40-cycle budget against a long job, then the default budget
     - ``ErrWatchdog``
   * - ``wdog_skip_slice``
     - with the watchdog registers at their reset values, H.264 P slices of a
       1920x1088 picture with every macroblock skipped (8,160 mb_skip_flag
       and end_of_slice_flag bins, no residual block): with unit requests,
       with the bins alone, and with a parser that waits for each response
       before the next request; every job is exact
     - watchdog
   * - ``err_bus_timeout``
     - a read that is never answered: the bus timeout and ``BUS_HANG``, a
       soft reset that cannot drain, the pin reset that clears it
     - ``ErrBusTimeout``, R10
   * - ``err_desc``
     - every descriptor check, half of them followed by a begin for the
       failed job, then exact jobs
     - ``ErrDesc``
   * - ``err_tables``
     - a job without tables, a table load refused while a job runs
     - ``ErrTablesInvalid``
   * - ``err_snapshot``
     - ``SnapWpp`` and ``SnapDep`` requests with only the other kind or no
       kind enabled, and ``save_end`` on a final ``TermEndOfSlice`` without
       ``SAVE_DEP``, each followed by an exact job. The decoder's failing
       job is checked exactly and the encoder's for its code
     - ``ErrSnapshotInvalid``
   * - ``err_request``
     - residual requests with a size, component, scan or category out of
       range
     - ``ErrRequest``
   * - ``err_parser_abort``
     - ``SynAbort`` at a random point of a job
     - ``ErrParserAbort``
   * - ``err_host_abort``
     - ``CTRL.ABORT`` while a begun job waits for the rest of its script
     - ``ErrHostAbort``
   * - ``err_prefetch_slice``
     - DECERR on the input of the job prepared behind a long running job;
       the running job is exact, the victim completes ``NotRun``
     - R6
   * - ``err_prefetch_init``
     - SLVERR on the initial states of the prepared job
     - R6
   * - ``err_late_write``
     - SLVERR, 400 cycles late, on the last burst of a job while the next
       job runs; the error lands in the first job's record only
     - R6
   * - ``axi_error_pairs``
     - six rounds: the error B responses of a job that has ended and the
       error R response of the running job behind it are held, then
       released in the same cycle or one cycle apart in either order, which
       a monitor of the test confirms. The first job completes
       ``ErrAxiWrite`` with the model's bin and block counts, the second
       ``ErrAxiRead``, and a clean job follows. RREADY and BREADY are
       checked high in every cycle
     - AXI ports, ``ErrAxiRead``, ``ErrAxiWrite``
   * - ``err_prefetch_unbegun``
     - the input read of a prepared job fails after the job before it has
       completed, at once and 100 cycles later. The job completes
       ``ErrAxiRead`` and ``NotRun`` within 20,000 cycles, by itself when no
       begin comes, and with its begin answered ``RspAborted`` when the
       begin follows the error
     - R6
   * - ``err_cmpl_write``
     - SLVERR on a completion write: ``CMPL_ERR`` with its slot, the
       interrupt, the ring held, then ``CMPL_ERR_CLEAR`` and the record
       written again
     - R8
   * - ``enc_record_errors``
     - bad magic or block tag, an empty listed sub-block, a sign hiding
       parity violation, a short record stream; the code is checked, the
       error position is informative only
     - encoder record errors
   * - ``corrupt``
     - one random byte of each slice overwritten, each damaged job followed
       by a clean one; see below
     - use case 2, R7
   * - ``reset_pin``
     - pin reset of the engine, the interconnect and the parser in
       mid-traffic; a register read and a syntax request waiting through it
       complete together in the fifth cycle after the reset; the registers
       after it, then exact jobs
     - R9, resets
   * - ``reset_soft``
     - soft reset in mid-burst with the bus running on; every owed response
       is ``RspAborted``, ``SOFT_RESET_DONE`` alone is set, the outputs that
       a pin reset holds low are low through the engine reset while RREADY
       and BREADY stay high, then exact jobs
     - R9, resets
   * - ``reset_soft_parser``
     - soft reset while requests wait for their responses behind a stalled
       parser
     - resets
   * - ``reset_phases``
     - pin and soft reset with a job prepared (its begin held back), running,
       and ended with its B responses 600 cycles late, each followed by an
       exact job
     - resets

.. list-table:: Saved context set tests
   :header-rows: 1
   :widths: 18 57 25

   * - Test
     - What it checks
     - Covers
   * - ``saved_wpp_dep``
     - an H.265 picture of five rows of five CTUs with one job per row
       substream or segment piece. Each row takes a ``SnapWpp`` after its
       second CTU, and segments end after the first, second (both kinds at
       one point, once by request and once by ``save_end``) and fourth CTU
       and at the row end. Each job restores the row above or the segment
       before it. The picture runs at 100 cycles of latency with an eager
       parser, where the snapshot hold is measured, and again with 25% W
       readiness
     - V1, V2, V3, V8
   * - ``saved_interleaved``
     - the same picture with a job of an H.264 slice chain (dependent-slice
       sets through ``save_end``) and of a second H.265 picture (wavefront
       rows) between every pair of its jobs, each stream at its own
       addresses
     - V6
   * - ``saved_write_error``
     - SLVERR 1,500 cycles late on the first burst of a wavefront set and on
       the second burst of a dependent-slice set while a long job runs. The
       writer completes ``ErrAxiWrite`` with only the flag of its sound set,
       and the running job and a job restoring the sound set are exact
     - V4
   * - ``saved_raw_hazard``
     - B responses of ID 11 held for 3,000 cycles after the writer ended,
       while memory holds a different set and takes the new data only with
       the B response. The restoring job must not start before the release
       and must be exact, and the bus monitor watches every ID 1 read
     - V6
   * - ``saved_reset``
     - pin reset and soft reset after the first burst of a set and inside a
       burst. A table-image job whose begin is on the port from the first
       cycle after the reset and a job restoring a set completed before the
       reset are exact
     - V5, resets
   * - ``saved_notrun_between``
     - between a writer and the job restoring its set: a failed descriptor
       check (init type, init or save address alignment, zero count, half
       with their begins played), a read error on the set itself, and
       ``CTRL.ABORT`` of a ready head job that enables a save kind at the
       set's address
     - V4

In the measured run the parser sends every request as soon as the port takes
it, as a parser that takes the wavefront set right after the last block of
the second CTU would. The hold of a snapshot is counted from the later of
the previous request's response and the cycle after the snapshot's
acceptance to its own response, so it includes any wait for earlier bins to
be committed. For a snapshot that finds the buffer free it must not exceed
36 cycles in the decoder and 39 in the encoder, which is what the
specification's figures (37 cycles after acceptance, or 35 and at most 39
after the previous response) give in this count. The pictures send every
snapshot right behind a residual request, so the specification's later
figures for a snapshot right behind a begin (decoder) or a ``SynRaw``
(encoder) are not measured. For two snapshots at one point the count runs to
the second response and is printed only, because the
specification gives an approximate figure. The start of each job is printed
as the cycles from the response that ended the job before it in the ring to
its begin response, grouped by what it restores. The specification's restore
delays are approximate, so these figures are not checked either.

The figures below were measured by ``make build/tb/sim-dec/saved_wpp_dep.res``
and ``make build/tb/sim-enc/saved_wpp_dep.res`` (seed 1). The encoder's hold
misses the specification's figure and is a known failure.

.. list-table:: Saved-set timing in cycles at 100 cycles of latency
   :header-rows: 1
   :widths: 52 16 16 16

   * - Figure
     - Decoder
     - Encoder
     - Specification
   * - hold of one snapshot, longest
     - 35
     - 39
     - 36
   * - hold of two snapshots at one point
     - 85
     - 89
     - about 90
   * - start after the job that took a wavefront set in mid-job
     - 175
     - 175
     - about 170
   * - start after the job that saved a dependent-slice set at its end
     - 287
     - 283
     - about 300
   * - start of a table-image job after the job before
     - 6
     - 5
     - not given

A last position outside the block (``ErrLastPos``) cannot be reached from a
bitstream: the last position prefix is truncated unary with cMax
(log2 size << 1) - 1 and its suffix has a fixed length, so every coded value
lies inside the block. The check guards the walk and has no directed test.

Port ordering, record and position tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests pin down rules where a design can be right in random traffic
and wrong at one alignment: the W data of a burst, the order of responses
around an error, the capacity check of a block's records, the error position
and the watchdog budget of a block. Each failed on an RTL that broke its
rule.

.. list-table:: Ordering, record and position tests
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Builds
     - What it checks
   * - ``slice_beat_race``
     - enc
     - a 522-byte slice (260 bypass requests of 16 bins and an end of slice)
       streamed at 2 cycles of latency with every channel prompt, with eight
       sets of bin values, each job first after a pin reset; every W beat as
       it is sent, the slice in memory, the bytes past it and the completion
       record
   * - ``slice_beat_sweep``
     - enc
     - slice lengths over every byte offset of a 16-beat burst at latencies
       1 to 4 under four response timings, random lengths and buffer
       offsets, then 16 throughput-workload jobs at latency 100, with the
       checks of ``slice_beat_race``
   * - ``slice_burst_abort``
     - enc
     - ``CTRL.ABORT`` 0 to 15 cycles after the first W beat of a slice burst,
       and the watchdog ending 16x16 and 32x32 jobs at swept budgets; the
       code, flags and responses, no byte below word 2 sent wrong, and an
       exact job after each
   * - ``record_beat_sweep``
     - dec
     - record streams of 18 to 49 beats at latencies 1 to 4 under four
       response timings, with saved sets; every record beat as it is sent
   * - ``record_overflow_fit``
     - dec
     - an 8x8 block, a 16x16 block of four sub-blocks, a regular bin and an
       end of slice at record capacities 176 and 160, in lockstep at latency
       4: the 16x16 block is answered ``RspAborted`` and the job ends
       ``ErrRecordOverflow``; the records of answered blocks are complete
   * - ``record_overflow_sweep``
     - dec
     - H.265 blocks of every size and H.264 blocks, the capacity stepped by
       16 bytes from the block's header slot to one beat past its fit, in
       lockstep and streamed; every response, code, flag, word 3 and word 6
   * - ``order_request_cut``
     - both
     - a request with a bad field (bypass count 0, terminate kind 3, op code
       12) or a begin after three requests streamed at latency 3; the
       requests before it are answered ``RspOk`` with their bins and the
       rest ``RspAborted``
   * - ``order_block_cut``
     - both
     - the same after a 32x32 block, which is coded and answered ``RspOk``
   * - ``order_record_cut``
     - enc
     - four 32x32 blocks whose fourth header has a bad marker, or whose
       record length covers three; the third block is answered ``RspOk``
   * - ``order_record_count``
     - enc
     - six 4x4 blocks whose third lists an empty sub-block; word 6 is 3
   * - ``order_random``
     - both
     - mixed requests and blocks of both standards, then one bad field, op
       code, early begin, record marker, record underrun, empty sub-block
       or sign parity violation at a random place; every response and the
       completion record against the model
   * - ``errpos_init``
     - dec
     - slices too short for the nine bits of the initialization (the
       one-byte slice 0x40 among them) and initial offsets of 510 and 511,
       some behind emulation-prevention bytes; word 1 against the model
   * - ``errpos_steps``
     - dec
     - EGk prefixes past the limit at every bit offset of a byte, behind
       emulation-prevention bytes, in both standards, then level range,
       underrun, trailing data and terminate value errors; word 1 and word 6
       against the model, except that the position of an H.265 level range
       error must lie between the model's and the slice length, because the
       engine's failing step is then the last bin of the sub-block
   * - ``range_order_cut``
     - dec
     - H.265 blocks whose last or a middle listed sub-block holds a level just
       outside the 16-bit range, the slice cut right after that sub-block, with
       clean blocks ahead and a second block, a regular bin or a snapshot after
       it; a middle sub-block followed by an escape longer than the standard
       allows; slices that end inside the level's sub-block; escapes too long in
       both standards and H.264 levels out of range, cut after the failing bin or
       the block. The code, word 1 (for an H.265 level at the last bin of its
       sub-block), words 3 and 6, every response, the records of the blocks
       answered ``RspOk`` and nothing written past word 3. Where the slice ends
       inside the level's sub-block the expected code is ``ErrSliceUnderrun``,
       while the model, which checks the level at once, gives ``ErrLevelRange``
   * - ``range_order_random``
     - dec
     - 32 random H.265 jobs with a level out of range or an escape too long at a
       random place of a random block, cut between the failing bin and a few
       bytes past its sub-block, each followed by a clean job, streamed at
       latency 3 with prompt record writes and then with writes of 60 to 120
       cycles and WREADY high in 30 % to 70 % of cycles; the checks of
       ``range_order_cut``
   * - ``wdog_block_budget``
     - both
     - ``WDOG_BASE`` and ``WDOG_PER_BYTE`` 0 with ``WDOG_PER_BLOCK`` 2^20 or
       0xFFFFFFFF, a block after a regular bin, a block first, and an
       encoder capacity of 0 (``ErrStreamOverflow``, not ``ErrWatchdog``);
       and a small per-block budget that must fire
   * - ``wdog_block_random``
     - both
     - random clean jobs of both standards with only the per-block term,
       in lockstep and streamed, none of which may time out
   * - ``walk_done_cut``
     - dec
     - an H.265 32x32 block of 1,024 nonzero coefficients, a second block of
       each size, a regular bin and an end of slice, the slice cut one byte
       after the 32x32 block, at latency 3 with requests streamed, in 16
       value sets because the outcome depends on where the bits fall; the 32x32
       block is answered ``RspOk`` with its 2,064 record bytes written and
       counted, and word 6 is 2
   * - ``walk_done_sweep``
     - dec
     - 24 jobs of that shape with other first and second blocks, the cut a
       byte before, at or after the first block's end, or a second block
       whose first remaining level has an escape past the limit, four of
       them H.264, each with prompt memory and with record writes at 60 to
       120 cycles of latency and WREADY high in 30 % to 70 % of cycles;
       every response, code, error position, word 6 and the records against
       the model, and word 3 exact unless the model's walk shows a sub-block
       of the failing block that can be complete
   * - ``unit_init_cut``
     - dec
     - the one-byte H.264 slice 0x40 with begin, a regular bin, a ``SynUnit``,
       a regular bin and an end of slice, streamed at latencies 1 to 12 and in
       lockstep, then with a snapshot or a ``SynAbort`` in place of the unit
       and in H.265; the begin is answered ``RspOk`` and every later request
       ``RspAborted``
   * - ``unit_init_offset``
     - dec
     - initial offsets of 510 and 511 in both standards with a ``SynUnit``, a
       snapshot or a ``SynAbort`` first or second after the begin, streamed
       and in lockstep; the request after the begin is charged, and word 6
       does not count it when it is a residual request
   * - ``unit_raw_reinit``
     - dec
     - I_PCM macroblocks (and H.265 pcm_flag paths) whose re-initialization
       finds 510 or 511, followed by a ``SynUnit``, a snapshot or a
       ``SynAbort``; the ``SynRaw`` is answered ``RspOk`` with its bits and
       every later request ``RspAborted``
   * - ``unit_record_cut``
     - enc
     - H.264 and H.265 blocks whose record fails (stream too short, empty
       sub-block, wrong header field) right before a ``SynUnit``, a snapshot,
       a ``SynAbort`` or a terminate with ``save_end``
   * - ``unit_cut_random``
     - both
     - random jobs of both standards with an initialization error, an
       underrun, a level error, a record overflow or record error, a
       must-end terminate of 0, a bad request, a ``SynAbort`` or the end of
       the job right before a ``SynUnit``, a snapshot, a ``SynAbort`` or a
       terminate with ``save_end``, streamed and in lockstep at six
       latencies; every response, the code and flags, word 6, word 1 of the
       decoder, word 3 and the records and sets against the model
   * - ``abort_after_done``
     - dec
     - H.265 jobs of a dense block (mostly 32x32), a second dense block and
       more requests, and H.264 jobs of four dense 4x4 blocks, ended by
       ``CTRL.ABORT`` 0 to 150 cycles after the first block's done pulse, by
       an AXI read error on the slice bytes behind the first block, released
       0 to 150 cycles after that pulse, and by watchdog budgets from the
       smallest that lets the first block pass to 150 cycles above it; the
       slice is placed so that a 4 KB boundary follows the first block's
       bytes, and the reads behind it are held until the end or the whole
       slice is read 60 to 200 cycles late, with record writes at 60 to 120
       cycles of latency and WREADY high in 30 % to 70 % of cycles; every job
       must end, the responses are the model's up to the first
       ``RspAborted``, the code is the event's, word 6 lies between the
       blocks answered ``RspOk`` and the block in progress, the bins, word 2
       and word 1 are at least the model's for the requests carried out, the
       records of blocks answered ``RspOk`` are complete and counted in word
       3, and any other beat up to word 3 is the model's or untouched
   * - ``abort_after_done_reset``
     - dec
     - the same jobs ended by a soft reset 0 to 150 cycles after the first
       block's done pulse, the held reads answered up to 300 cycles later;
       the drain ends without ``BUS_HANG``, every owed request is answered
       ``RspAborted``, the written record beats are the model's or
       untouched, and the same job run again and a random job are exact
   * - ``abort_after_done_timeout``
     - dec
     - the same jobs with the reads behind the boundary never answered and
       ``BUS_TIMEOUT``, 0 until then, set to 1 to 100 cycles 0 to 150 cycles
       after the first block's done pulse; ``ErrBusTimeout`` with
       ``BUS_HANG``, the checks of ``abort_after_done``, then a pin reset of
       the engine and the interconnect and an exact job

Stress tests
~~~~~~~~~~~~

The stress tests drive the corners where units wait on each other: the
syntax port, the engine, the walks, the record and slice streams and the
saved-set writes. Their jobs come from three streams: random jobs of either
standard, H.265 row pieces, and H.264 slices chained through their
dependent-slice sets. A row piece has CTUs of every block size and
component, takes a wavefront set after its second CTU (and sometimes a
dependent-slice set at the same point), saves a dependent-slice set at its
end through ``save_end`` or a request, and restores the wavefront set of
the piece before it. In every stress test each completion write is checked
against the bus: the completion record of a job is written only when none
of its record, slice-byte or saved-set bursts lacks its B response. A hang
fails the run at the limit of the wait for the jobs (3,000,000 cycles a
batch) or at the cycle limit.

.. list-table:: Stress tests
   :header-rows: 1
   :widths: 18 57 25

   * - Test
     - What it checks
     - Covers
   * - ``stress_bus``
     - 24 jobs at 60 to 300 cycles of latency with stall stretches on every
       AXI channel (AR and R up to 400 cycles, AW and W up to 600, B up to
       800), then 6 jobs at 3,000 to 3,600 cycles of read and write latency
       with ``BUS_TIMEOUT`` at 4,096, which must not time out; every channel
       is stalled 500 cycles or more
     - R10, V6
   * - ``stress_port``
     - 20 jobs with the parser holding back requests and responses for
       stretches of 100 to 600 cycles, then long jobs with responses or
       requests held 3,000 cycles at once while residual requests queue
     - syntax port
   * - ``stress_host_abort``
     - ``CTRL.ABORT`` at a snapshot write, at a record or slice write and at
       a random point of a job with another behind it, nine times, then
       with both rings full. Each job completes as the model says or with
       ``ErrHostAbort``: not run with every response aborted, or with exact
       responses up to the abort, the records of every block answered
       ``RspOk`` written and counted, counts within the whole job's, and
       each saved set equal to one of the model's at that point. One job
       per abort at most; later jobs exact
     - ``ErrHostAbort``
   * - ``stress_parser_abort``
     - ``SynAbort`` right after a snapshot or a residual request under bus
       and port stalls, each followed by a job restoring the wavefront set
       taken before it, then in every fourth job queued behind full rings.
       The decoder is exact, the encoder is checked by code, counts and sets
     - ``ErrParserAbort``
   * - ``stress_soft_reset``
     - twelve soft resets: at a snapshot write, at an output write, with
       output held behind a stalled W channel, with both rings full, with
       responses held by the parser, and at a random point. The drain ends
       without ``BUS_HANG``, every owed response is aborted, the bus is
       idle, only ``SOFT_RESET_DONE`` is set, completion records left in
       memory are exact, then exact jobs, one restoring a set saved before
       the reset
     - R9, resets
   * - ``stress_end_buffered``
     - nine jobs that end on the port while W or AW is held, or B
       responses are held, for 1,500 to 6,000 cycles from their last block,
       with a job restoring their dependent-slice set behind them; six at
       least must end during the hold, and all are exact
     - R4, V6
   * - ``stress_watchdog_hold``
     - W, AW or B held 45,000 cycles from the first block of a job of
       sixteen large blocks and of a row piece with two snapshots at one
       point, with ``WDOG_BASE`` 2,000 and ``WDOG_PER_BYTE`` 0. No
       ``ErrWatchdog``, and with W or AW held the job is still running at
       the release
     - R10
   * - ``stress_mix``
     - 64 jobs of both standards, every H.265 size and H.264 category, the
       bus and port timing changing every eight jobs
     - use case 1

Every stress test passes in both builds with seed 1, in the simulator and in
Verilator (``make build/tb/sim-dec/<test>.res`` and ``make
build/tb/sim-enc/<test>.res``).

Stall breakdown
~~~~~~~~~~~~~~~

``perf_dec`` and ``perf_enc`` print the cycles of each stall cause over
their 16 jobs. The sum of the causes must equal the sum of the cycle counts
(word 7) of the jobs' completion records. Seed 1 gives the figures below, from
``make build/tb/sim-dec/perf_dec.res`` and
``make build/tb/sim-enc/perf_enc.res``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Cause
     - Decoder (cycles)
     - Encoder (cycles)
   * - ``issue``
     - 100,988 (86.8 %)
     - 80,956 (99.2 %)
   * - ``window``
     - 0
     - 0
   * - ``forward``
     - 0
     - 0
   * - ``memory``
     - 0
     - 0
   * - ``init``
     - 52
     - 16
   * - ``walk``
     - 15,050 (12.9 %)
     - 491 (0.6 %)
   * - ``syntax``
     - 240
     - 179
   * - sum of the causes
     - 116,330
     - 81,642
   * - sum of the completion records
     - 116,330
     - 81,642

Corruption campaign
~~~~~~~~~~~~~~~~~~~

Each slice comes from the model's encoder and ends with ``TermMustEnd``. The
slices carry no PCM samples, because those are raw bytes that no check of the
engine can protect.
One random byte is replaced by a different value, and the model decodes the
damaged bytes as well. Where the model finds no error, the design must match
it exactly. Every damaged job must end within four times the cycles of its
clean twin plus 1,000 (both from the completion records), at least 95% must
be flagged, and the clean job after each must be exact. The test prints the
flagged share, the worst ratio to the bound, how often the design's code
differs from the model's, and the count per error class.

Cover points
------------

Functional coverage is kept in covergroups of the testbench and in cover
properties of the RTL. Verilator records both under ``make coverage`` (see
the coverage reference), and every bin of every covergroup must be reached in
each variant. ``slp_tb_cov`` samples what the testbench sees at the ports,
and ``slp_tb_cov_probe``, bound into the top level, samples the probe nets
where the ports show nothing. A block is counted only when its job is checked
exactly and its response is ``RspOk``.

.. list-table:: Covergroups
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Bins
     - Sampled from
   * - ``cg_hevc_block``
     - H.265 block size, scan order, colour component and sign data hiding
       (enabled for the block), crossed, and a block with a hidden sign
     - residual requests and the job's script
   * - ``cg_avc_block``
     - H.264 category crossed with the left and the above neighbor (outside
       the macroblock and unavailable, not coded, coded), and category with
       component crossed with frame or field scan
     - residual and unit requests, and a copy of the model's H.264 walk for
       the neighbor flags
   * - ``cg_hevc_level``
     - Rice parameter 0 to 4, coeff_abs_level_remaining prefix length 0 to
       ``HevcRemPrefixMax`` (17), and each Rice parameter with and without an
       escape (prefix of four or more)
     - the block's coefficients, walked with the standard's greater-1 and
       Rice rules
   * - ``cg_avc_level``, ``cg_avc_escape``
     - coeff_abs_level_minus1 prefix 0 to 14, and the EG0 suffix prefix 0 to
       ``AvcEg0PrefixMax`` (14)
     - the block's coefficients
   * - ``cg_terminate``
     - each terminate kind with both values
     - terminate requests and the model's bins
   * - ``cg_bypass``, ``cg_bypass_group``
     - bypass requests of 1 to 16 bins, and the groups of 1 to 4 bins that
       the port issues for them
     - bypass requests that were carried out
   * - ``cg_response``
     - every operation and every status
     - syntax responses
   * - ``cg_bin_group``
     - regular groups of one bin, of two bins on one context and of two bins
       on two contexts, in each standard
     - ``ctx_wr``: two writes are a pair on two contexts, and one write whose
       state lies two transitions (but not one) from the bank is a pair on
       one context
   * - ``cg_completion``
     - every completion code of the variant except ``ErrLastPos``, and success
       and failure in each of the 16 ring positions
     - the completion record at the B response of its write (ID 10)
   * - ``cg_axi_read``, ``cg_axi_write``
     - OKAY, SLVERR and DECERR on every read and write ID of the variant
     - R beats with ``RLAST``, and B responses
   * - ``cg_reset``
     - pin and soft reset, each in every phase of a job (idle, prepared,
       running, completing)
     - ``rst_ni`` and the ``CTRL.SOFT_RESET`` write, against ``job_active``,
       the descriptor tail and the completion writes

A job is prepared when it has been queued and none runs or completes, and
completing from the end of ``job_active`` until its completion record has an
OKAY response. Note that a state forwarded over two single-bin groups on one
context and written once looks like a pair on one context in
``cg_bin_group``. Bypass groups inside the walks and the pairing choices of the
engine are not visible to the testbench. The RTL covers them with its own
cover properties, which the coverage report lists by module and label.

Each run also prints these counts, which the coverage report checks.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Reached by
   * - eight reads and eight writes outstanding
     - ``bursts_rd`` and ``bursts_wr``
   * - R beats of different IDs interleaved
     - ``random``, ``ring``
   * - read and write error responses
     - ``err_axi_read``, ``err_axi_write``, R6 and R8 tests
   * - responses ``RspOk``, ``RspAborted``, ``RspEnded``
     - ``random`` and the error tests
   * - two context writes in a cycle, and two on one context
     - ``same_ctx``, ``random``
   * - every completion code of the error table except ``ErrLastPos``
     - the error tests and ``corrupt``

Deliberate test bugs
--------------------

Each fault is planted by ``dv/tests/plant_fault.sh`` in a copy of the RTL,
never behind a switch in the product. It changes one net of the decoder's
top level or of its ``slp_core``. ``make planted`` runs ``random`` on each
copy and requires the message that names the fault.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 16 44 40

   * - Fault
     - Effect at the ports
     - Message that catches it
   * - coefficient
     - coefficient 0 of every H.265 sub-block that holds one is written one
       too large
     - ``record beat ... expected``
   * - context
     - the state written to context 84 has its low bit flipped
     - ``context read ... bank holds``
   * - bins
     - the completion record counts one regular bin too many
     - ``regular bins ... in the completion record``
