Reference model
===============

The reference model is the SystemVerilog package ``slp_model_pkg`` in
``dv/model``. It codes whole jobs at transaction level in both directions:
from a job script and its coefficient blocks it produces the slice bytes,
and from slice bytes and the same script it produces the decoded values and
blocks. It also builds the table image that firmware loads. It is written
from the two standards (ITU-T H.264 clause 9.3, ITU-T H.265 clauses 7.3.8.11
and 9.3), the Ghent thesis *Hardware/Software Co-design van de
H.264/AVC-codec* (appendix B) and the HEVC binarization thesis, and from
this specification. It shares no code with the RTL.

The package imports ``slp_pkg`` and uses its types (``slp_syn_req_t``,
``slp_syn_rsp_t``, ``slp_rec_hdr_t``, ``slp_err_e`` and the context map
constants). It uses classes, queues and functions only, with no
``randomize()``, DPI or UVM, and runs in Verilator (``--binary``)
and in the project simulator.

Compilation
-----------

Compile ``rtl/pkg/slp_pkg.sv`` and ``dv/model/slp_model_pkg.sv`` with
``dv/model`` on the include path. The package includes its parts:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``slp_model_tables.svh``
     - rangeTabLPS, transition tables, H.264 (m, n) pairs, H.265
       initValues, initial states and the table image
   * - ``slp_model_util.svh``
     - emulation prevention, scans, binarization strings, context index
       functions
   * - ``slp_model_block.svh``
     - ``slp_block``
   * - ``slp_model_job.svh``
     - ``slp_item``, ``slp_job``, ``slp_result``
   * - ``slp_model_coder.svh``
     - ``slp_arith_enc``, ``slp_arith_dec``, ``slp_coder``
   * - ``slp_model_avc.svh``, ``slp_model_hevc.svh``
     - the H.264 and H.265 residual walks
   * - ``slp_model_engine.svh``
     - ``slp_model``, the job-level model
   * - ``slp_model_gen.svh``
     - ``slp_gen``, seeded generators and corner blocks
   * - ``slp_model_thesis.svh``
     - rows of the Ghent thesis for directed checks

Table image
-----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Function
     - Result
   * - ``table_image(output byte unsigned image[])``
     - the whole image, 1,024 + 512 x 512 bytes
   * - ``table_beats(output slp_beat_t beats[$])``
     - the same image as 16-byte beats, byte 0 in bits [7:0]
   * - ``table_header(output byte unsigned header[])``
     - the 1 KB header
   * - ``init_block_offset(standard, init_type, slice_qp)``
     - byte offset of a job's initial-state block
   * - ``init_state(standard, init_type, slice_qp, ctx)``
     - one state byte ``{valMPS, pStateIdx}``
   * - ``init_bank(standard, init_type, slice_qp)``
     - the 512 states of a job as ``slp_bank_t``
   * - ``lps_range(p_state, quarter)``, ``trans_mps(p_state)``,
       ``trans_lps(p_state)``
     - the standards' tables

Initial states follow clause 9.3.2.2 of H.264 and 9.3.2.2 of H.265 with
SliceQP clipped to 0 to 51. Every residual context and every other context
with a value in the standards carries that value. These entries are 0:

* H.264 ctxIdx 11 to 59 in I slices, which the standard leaves undefined;
* H.265 contexts that the standard defines for P and B slices only (cu_skip_flag,
  pred_mode_flag, part_mode bins 1 to 3, rqt_root_cbf, merge_flag, merge_idx,
  inter_pred_idc, ref_idx, mvp flags, abs_mvd flags) in initType 0;
* bytes 399 to 511 of H.264 blocks and 155 to 511 of H.265 blocks;
* H.265 blocks of init type 3, and every block of a QP above 51.

H.264 ctxIdx 276 (end_of_slice_flag) holds pStateIdx 63 with valMPS 0, the
state that the standard assigns to it. The fifth cbf_cb and cbf_cr context
takes 154, the value that later editions of H.265 give it. The image uses the
standard's ctxBlockCatOffset for every H.264 category. The Ghent thesis's
table B.8 gives last_significant_coeff_flag ranges 210 to 213 and 214 to 228
for chroma DC and AC, which is a misprint. The model and the engine use 210
to 212 and 213 to 226.

The header also carries the cost section that ``slp_rdo`` reads, in the
place the CABAC block leaves reserved: a regular bin of state ``σ`` costs
``round(-4096 * log2(p))`` at byte ``384 + 4σ + 2·outcome``, where ``p`` is
the probability of the outcome at that state (the LPS probability
``0.5 * a^σ`` with ``a = (0.01875 / 0.5)^(1/63)``, the MPS probability its
complement), and the terminate bin costs the same function of the
probability 2/383 of a 1 at bytes 640 and 642. The CABAC block reads only
bytes 0 to 383, so its results do not depend on these bytes.

Rate-distortion cost model
--------------------------

``slp_rdo_model`` (in ``slp_model_rdo.svh``) takes the request items of
``slp_rdo`` one at a time and gives the results they must produce, so a
test knows every expected result when it sends the item. It holds the base
set, the configuration of the last setup, the framing state and the status
of the open decision and candidate, and a copy of the memory that saves
write and setups read. A candidate is coded from a copy of the base: its
syntax bins directly, its residual blocks through the model's own encoder
walks (``slp_model_avc`` and ``slp_model_hevc``), with the unit item's
neighbor and own coded_block_flags loaded into the H.264 walk. Each regular
bin adds the cost of its outcome from the image's cost section and moves
its context as ``encode_decision`` does, so the costs and the states follow
the CABAC encoder model exactly. The model applies the framing, error and
ordering rules of the interface specification of ``slp_rdo`` in request
order, and keeps the register counters and ``FIRST_ERROR`` as the host
would read them, with the bin counters as a range where a candidate fails.

Job scripts
-----------

A job script (``slp_job``) holds the descriptor fields and the ordered
syntax port requests (``slp_item``: an ``slp_syn_req_t`` and, for a residual
request, an ``slp_block``). The encoder direction codes the values in the
requests and the coefficients of the blocks. The decoder direction reads the
same script and ignores them, so one script drives both directions.

.. list-table:: ``slp_job`` fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``standard``, ``init_type``, ``slice_qp``, ``field_pic``,
       ``sign_hiding``, ``init_saved``, ``zero_prefix``, ``tag``
     - descriptor fields, as in ``slp_desc_ctrl_t``; ``ctrl()`` packs them
   * - ``init_addr``, ``wpp_addr``, ``dep_addr``, ``save_wpp``, ``save_dep``
     - descriptor words 7 to 13; ``saved_words(desc)`` fills them in
   * - ``slice_capacity``
     - encoder output capacity in bytes, 0 for none
   * - ``record_capacity``
     - decoder record capacity in bytes, 0 for none
   * - ``cut_code``
     - what ends the job where its script stops: ``ErrRequest`` (the next
       job's begin arrives), ``ErrHostAbort`` (``CTRL.ABORT``) or
       ``ErrNone`` (the job keeps waiting)
   * - ``items``
     - the requests in port order

.. list-table:: ``slp_job`` request builders
   :header-rows: 1
   :widths: 45 55

   * - Method
     - Request
   * - ``add_begin()``
     - ``SynBegin`` with the job's tag
   * - ``add_regular(ctx, value)``
     - ``SynRegular``
   * - ``add_bypass(count, value)``
     - ``SynBypass``, bin ``j`` in ``value[j]``
   * - ``add_terminate(kind, value, save_end)``
     - ``SynTerminate``
   * - ``add_unit(unit)``
     - ``SynUnit``
   * - ``add_residual(blk)``
     - ``SynResidual`` with ``blk.resid()``
   * - ``add_raw(count, value, align, reinit)``
     - ``SynRaw``, first bit in ``value[count-1]``
   * - ``add_snapshot(kind)``, ``add_abort(code)``
     - ``SynSnapshot`` (``SnapWpp`` by default), ``SynAbort``

``records(beats)`` returns the encoder's input record stream for the
script's blocks, and ``copy()`` a deep copy. ``blank(op)`` gives a request
with only ``op`` and ``tag`` set, for hand-made requests.

A script normally ends with a terminate bin of 1 of an end kind. A script
that stops while the job still runs, or before its begin, leaves
``unfinished`` set in the result. The engine would then wait on the syntax
port, which the watchdog does not count, so corruption campaigns must end
their scripts with ``TermMustEnd``.

``cut_code`` describes what a test does after such a script. With
``ErrRequest`` the running job ends at the end of its script, as it does when
the begin of the next job arrives, and ``err_item`` is the number of
requests. The next job's begin belongs at the head of that job's own
script. With ``ErrHostAbort`` a running job ends the same way, and a job
that never received its begin is retired as ``NotRun``, which is how a
test expresses ``CTRL.ABORT`` on a ready head job.

Blocks
------

``slp_block`` holds one transform block as the record stream carries it.
``coef`` is in raster order of the block (``y * side + x``). An H.264 block
is one 4x4 block with the coefficient of scan position ``k`` at its raster
position (frame zigzag or field scan), slot 0 empty for categories 1 and 4,
and slots 0 to 3 for chroma DC.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Method
     - Result
   * - ``slp_block::avc(cat, blk_idx, c_idx, blk_tag)``
     - an empty H.264 block
   * - ``slp_block::hevc(log2_size, c_idx, scan_idx, tq_bypass, blk_tag)``
     - an empty H.265 block
   * - ``get(x, y)``, ``set(x, y, value)``, ``clear()``, ``copy()``
     - element access
   * - ``same(other)``
     - fields and coefficients equal
   * - ``bitmap()``
     - nonzero sub-blocks, bit ``ys * (side / 4) + xs``
   * - ``header()``, ``records(beats)``
     - the header beat, and the block appended to a record stream
   * - ``resid()``
     - the residual request fields
   * - ``image()``
     - text for messages

``hevc_apply_sign_hiding(blk)`` sets the sign of the first coefficient of
every sub-block whose sign is hidden from the parity of its levels, as an
encoder must. It leaves blocks with ``tq_bypass`` alone.

Running jobs
------------

An ``slp_model`` object stands for one engine of each variant. Its methods
return an ``slp_result``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Method
     - Action
   * - ``encode(job)``
     - encoder direction on the script's own records
   * - ``encode_records(job, beats)``
     - encoder direction on a given record stream, for record errors
   * - ``decode(job, bytes)``
     - decoder direction on escaped slice bytes
   * - ``retire(job, encoder, code)``
     - a job that completes ``NotRun`` for a reason the model cannot see:
       ``CTRL.ABORT`` while it waits for its begin (``ErrHostAbort``, the
       default), a read error or invalid tables
   * - ``reset()``
     - forgets the saved sets of both directions (a reset of the engine
       leaves sets in memory and has no counterpart in the model)
   * - ``keep_trace``
     - when set, results carry every bin in ``bin_trace``

A job whose descriptor fails its checks is not run (``not_run``), and every
request of its script is answered ``RspAborted``. The same holds for a
retired job. Neither writes a saved set.

Saved sets
~~~~~~~~~~

The model holds a sparse byte memory of saved sets for each direction
(``enc_sets`` and ``dec_sets``). The testbench runs a script through the
encoder for its bytes and then through the decoder, and with one memory a
job that overwrites the set it starts from would find its own set at the
second run. A job with ``init_saved`` starts from the 512 bytes at
``init_addr`` with bit 7 dropped, and bytes never written read as 0. Every
snapshot of a kind that the job enables is recorded with its address and the
whole bank, and written to memory in request order when the job ends, also
when an error ends the job after the snapshot. A job therefore sees every
set of the jobs before it, which is what the engine's ordering of saved-set
reads behind pending writes guarantees. A snapshot of a kind that the job
does not enable is ``ErrSnapshotInvalid`` of the request. A
``TermEndOfSlice`` request with ``save_end`` whose bin is 1 takes a
``SnapDep`` snapshot before the trailing check, so a trailing error keeps
the set. ``save_end`` on any other terminate is ignored. The descriptor
checks include the 512-byte alignment of the init address when
``init_saved`` is set and of each enabled save address.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Method
     - Action
   * - ``preload_set(addr, bytes)``
     - memory content of both directions that a host wrote itself
   * - ``read_set(encoder, addr)``, ``set_byte(encoder, addr)``
     - a set as a restoring job would read it, and one stored byte

.. list-table:: ``slp_result`` fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``err``, ``err_pos``, ``err_item``, ``err_block``
     - first error, its byte position as in the completion record, the
       index of the request that raised it and of the block (-1 for none)
   * - ``err_bit``
     - decoder: the slice data bits, after emulation-prevention removal,
       consumed up to and including the step that failed
   * - ``not_run``, ``overflow``, ``bytes_needed``, ``unfinished``
     - completion flags; ``unfinished`` is set when the script ends while
       the job waits for its begin or runs
   * - ``bytes``
     - encoder: the escaped slice bytes, cut at the capacity on overflow
       (after an error, every byte coded before it with the last one padded
       with zeros); decoder: its input
   * - ``stream_bytes``, ``record_bytes``
     - words 2 and 3 of the completion record
   * - ``rsp``
     - one ``slp_syn_rsp_t`` per request
   * - ``blocks``, ``records``
     - blocks completed, and their records as written by the decoder or
       read by the encoder
   * - ``regular_bins``, ``bypass_bins``, ``term_bins``, ``block_count``
     - completion record counts
   * - ``ctx_init``, ``ctx_after_block``, ``ctx_final``
     - context bank at the start, after every completed block, and at the
       end
   * - ``saved``, ``wpp_written``, ``dep_written``
     - the sets the job wrote (``slp_saved_set``: kind, address and bank,
       with ``image(bytes)`` giving the 512 bytes), and completion flags
       [27] and [28]
   * - ``bin_trace``
     - every bin as ``slp_bin_t`` (kind, context, value)

``stats()`` and ``cmpl(tag)`` pack the counts as ``slp_job_stats_t`` and as
the completion record without the cycle count. Terminate bins and blocks
saturate at 65535 there, while the result fields keep the full counts.

``saved_write_error(kind)`` applies an error response to a set of that kind,
which the model cannot see: the flag of the kind is cleared, and the code
becomes ``ErrAxiWrite`` unless the job already failed.
``saved_by_addr(last)`` gives the last set written to each address, which
memory holds after the job.

Responses
~~~~~~~~~

The model answers every request, as the engine must. The encoder returns
the same values as the decoder, so for a clean job the two response streams
are equal. Bypass bins come back with bin ``j`` in ``value[j]``, raw bits
with the first bit most significant, and a residual request returns
``cbf`` and ``sb_count`` (always ``cbf`` 1 in H.265). A terminate bin of 1 of
an end kind returns ``RspEnded``. The request that raises an error and every
later one return ``RspAborted``, except ``SynAbort`` itself, which returns
``RspOk``. A decoder terminate that fails the trailing check returns
``RspAborted`` with value 1. Requests before the begin that matches the
job's tag, or after the job has ended, return ``RspAborted`` and do not
affect the job.

In a running job these requests end the job with ``ErrRequest``:

* a begin, whatever its tag, which is then handled as a begin and returns
  ``RspAborted`` because no other job of the script can match it;
* ``SynBypass`` with a count of 0 or above 16, or ``SynRaw`` above 16;
* ``SynTerminate`` of kind 3;
* an operation code above 8 (the response echoes it);
* an H.264 residual request before the job's first unit request, or one
  with fields outside their ranges (both count as a block).

The encoder answers a ``TermMustEnd`` request of value 0 with
``ErrTermValue`` and codes nothing for it, while the decoder counts the
terminate bin that it decoded as 0. Records left in the encoder's input
after the job ends are ignored.

Positions and counts
~~~~~~~~~~~~~~~~~~~~

The decoder counts escaped slice bytes. ``err_pos`` is the number of bytes
that hold the bits consumed when the error was found. At initialization 9
bits are consumed, so an initial offset of 510 or more reports 2. A trailing
error reports the bytes up to and including the first offending one. A job
that ends cleanly consumes the whole slice length, because the trailing
check reads to its end. In the encoder ``err_pos`` is the capacity on
overflow. For another error the model gives the number of escaped bytes
completed before the error, as ``err_pos`` and as ``stream_bytes``. The
engine's ``err_pos`` of such a job trails the bytes it produced and may be
below its word 2, so, as the interface specification says of word 1, it is
informative only.

An encoder job overflows when the bytes it produces, or for a failed job
the bytes completed before the error, exceed ``slice_capacity``. Without an
error the result is ``ErrStreamOverflow`` with ``bytes_needed`` in word 2.
When an error ends an overflowed job, ``err`` is that error, ``overflow``
stays set and word 2 is ``stream_bytes``, the bytes counted up to the error.

``block_count`` counts every residual request carried out, including the
one in which an error occurred, so that block's index is
``block_count - 1`` (``err_block``). ``ctx_after_block`` and ``records``
cover completed blocks only. The model checks the range in H.264 after each
coefficient's sign and in H.265 after the last bin of the level's sub-block,
once the hidden sign is known, and the record capacity when a block ends. An
error in the bins between an H.265 level out of range and the end of its
sub-block therefore comes first. Bin counts and word 2 of a failed job may
differ from the engine's by the bins between the cause and its detection,
but ``err_pos`` may not. It covers the bits up to and including the failing
step, which is the bin that completes the coefficient for an H.264 level out
of range, the last bin of the sub-block for an H.265 one, and the first
excess one for a prefix that is too long.

Decoder checks
~~~~~~~~~~~~~~

After every renormalization and at every initialization the decoder
requires a range of 256 to 510 and an offset below it (``ErrArithRange``).
Reading past the slice data is ``ErrSliceUnderrun``. After a terminate bin
of 1 of an end kind the last bit that the decoder read is the
rbsp_stop_one_bit and must be 1. The bits after it up to the byte boundary
and every later byte, after emulation-prevention removal, must be 0. The
first offending byte gives ``err_pos`` of the ``ErrTrailing``, and a stop bit
of 0 points at the byte that holds it.

The prefix limits follow from the 16-bit coefficient range. An H.264 level
of magnitude 32768 has coeff_abs_level_minus1 32767 and a UEG0 suffix of
32753. EG0 codes values from 2^p - 1 to 2^(p+1) - 2 with p prefix ones, so
32753 needs 14, and a 15th one is ``ErrEgkPrefix``. An H.265 remaining
level is at most 32767 (baseLevel 1). With cRiceParam 0 it takes the 4 ones
of the TR prefix and an EG1 code of 32763, which needs 13 more ones because
2 x (2^13 - 1) is at most 32763 and 2 x (2^14 - 1) is not. So 17 ones is the
longest legal prefix, a larger cRiceParam needs fewer, and an 18th one is
``ErrEgkPrefix``. Shorter prefixes that still give a level outside -32768 to
32767 are ``ErrLevelRange``.

Random generators
-----------------

``slp_gen`` draws from a splitmix64 sequence of its own, seeded by its
constructor, so a seed gives the same jobs in every simulator.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Method
     - Result
   * - ``new(seed)``
     - generator; ``conforming_scans`` (1) keeps horizontal and vertical
       scans to the sizes where H.265 allows them, ``max_mbs`` (12),
       ``max_cus`` (8) and ``must_end_percent`` (70) shape the scripts
   * - ``below(n)``, ``range(lo, hi)``, ``chance(percent)``
     - raw draws
   * - ``hevc_block(log2_size, c_idx, scan_idx, tq_bypass, sign_hiding,
       qp, blk_tag)``
     - H.265 block with QP 22 statistics at ``qp`` 22, sparser above
   * - ``avc_block(cat, blk_idx, c_idx, blk_tag, field)``
     - H.264 block of any category, one in five empty
   * - ``avc_job(tag)``, ``hevc_job(tag)``, ``random_job(tag)``
     - whole scripts mixing syntax bins, bypass groups, unit requests,
       residual blocks of every size and component, I_PCM and pcm_flag
       paths with raw bytes, snapshots and end_of_slice_flag bins; each
       snapshot enables its kind in the descriptor and leaves the address
       to the host, and a job that enables ``SnapDep`` sets ``save_end`` on
       its final terminate
   * - ``hevc_throughput_job(blocks, tag, sign_hiding)``
     - the throughput workload: H.265 16x16 and 32x32 luma blocks at QP 22
   * - ``corner_last_final(log2_size, c_idx, scan_idx, sign_hiding)``
     - last coefficient at the final scan position
   * - ``corner_longest_escape(standard)``
     - a level of -32768 with the longest legal code
   * - ``corner_sign_hiding(distance, log2_size, scan_idx)``
     - first and last significant positions ``distance`` apart

H.264 scripts keep the macroblock geometry consistent: a picture width, a
first macroblock anywhere in the picture, and left and above availability
from the slice's own macroblocks, so every neighbor that the engine reads was
written in the same job.

Ghent thesis data
-----------------

These functions return rows of appendix B of the Ghent thesis so that a test
can compare the model's binarizers and context selection with them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Function
     - Rows
   * - ``thesis_eg0_rows(value, code)``
     - table B.2, EG0 codes
   * - ``thesis_ueg0_rows(value, code)``
     - table B.3, UEG0 codes
   * - ``thesis_example_block(coef)``
     - the 4x4 block of section B.4.2, raster order
   * - ``thesis_example_sigmap()``
     - its 25 significance map bins
   * - ``thesis_example_levels(level, code, sign)``
     - table B.10
   * - ``thesis_example_level_bins()``
     - its 49 level bins
   * - ``thesis_example_ctx(sig_ctx, last_ctx)``
     - table B.11 by raster position
   * - ``thesis_example_init(ctx, mps, p_state)``
     - table B.12, which matches an I slice at QP 30 (``ThesisInitQp``)

The binarizers are also available as strings: ``eg_bins(value, k)``,
``unary_bins(value, c_max)``, ``avc_ueg0_bins(abs_minus1)`` and
``hevc_remaining_bins(value, rice)``. Context indices come from
``avc_cbf_ctx``, ``avc_sig_ctx``, ``avc_abs_ctx``, ``hevc_last_ctx`` and
``hevc_sig_ctx``, scans from ``avc_scan`` and ``hevc_scan``, and emulation
prevention from ``ep_insert`` and ``ep_remove``.

Self-test
---------

``dv/model/model_selftest.sv`` checks the model against the thesis rows and
the standards' formulas, round-trips random jobs of both standards through
the encoder and the decoder (saved sets included), and runs the corner
blocks, the prefix limits, damaged slices and request errors. It also covers
these rules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task
     - Checks
   * - ``trailing_checks``
     - a cleared stop bit is ``ErrTrailing`` at its byte with the terminate
       answered ``RspAborted``, and zero words are judged after
       emulation-prevention removal
   * - ``request_checks``
     - every out-of-range request and a begin inside a job end it with
       ``ErrRequest`` in both directions and are ignored before the begin,
       the largest legal counts, the H.264 unit rule, and ``cut_code``
   * - ``encoder_checks``
     - a must-end terminate of 0, unread records, overflow alone and
       followed by a parser abort, and saturation of word 6 on a job of
       65,540 blocks
   * - ``retire_checks``
     - ``CTRL.ABORT`` on a ready head job through ``retire`` and through a
       script without its begin
   * - ``saved_set_checks``
     - a set equals the bank at its snapshot and restores the next job, as
       often as it is used; bit 7 dropped on reading and unused contexts
       passed through; ``save_end`` on a bin of 1 only, also when
       ``SAVE_DEP`` is off (``ErrSnapshotInvalid``) and before a trailing
       error; snapshots of a kind not enabled; errors after a snapshot;
       the last of several snapshots; both kinds at one point; ``NotRun``
       jobs in between; a job overwriting its own init set; an H.264 chain;
       the alignment checks; ``saved_write_error``

It takes ``+seed=N`` (1) and ``+jobs=N`` (200) and ends with a line
``N passed, N failed``.

.. code-block:: sh

   verilator --binary --top-module model_selftest -Irtl/include -Idv/model \
       rtl/pkg/slp_pkg.sv dv/model/slp_model_pkg.sv dv/model/model_selftest.sv
   obj_dir/Vmodel_selftest +seed=1 +jobs=200
