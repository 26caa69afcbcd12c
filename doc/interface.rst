Interface specification
=======================

Slipway-CABAC is built as two variants with identical ports. ``slp_cabac_dec``
reads slice data bytes and writes coefficient records. ``slp_cabac_enc`` reads
coefficient records and writes slice data bytes. A host CPU programs the
engine through APB4 and writes job descriptors into a ring in memory. A
macroblock or CU parser (decoder) or writer (encoder) drives the syntax port
in slice order and hands each transform block to the engine as a residual
request. All numbers are decimal unless written in hexadecimal, all memory
structures are little-endian, and types and constants named here are those
of the package ``slp_pkg``.

Ports
-----

Every port is synchronous to ``clk_i`` (333 MHz in the reference flow).

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - clock
   * - ``rst_ni``
     - in
     - asynchronous active-low reset, released through a two-stage
       synchronizer
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[11:0]``,
       ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``
     - in
     - APB4 requester signals; ``pstrb_i`` and ``pprot_i`` are ignored and
       every write is a full word
   * - ``pready_o``, ``prdata_o[31:0]``, ``pslverr_o``
     - out
     - APB4 completer signals
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*``, ``axi_r*``
     - 
     - AXI4 manager, 128-bit data, 40-bit address, 4-bit ID; no lock, QoS,
       region or user signals
   * - ``irq_o``
     - out
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``syn_req_valid_i``, ``syn_req_ready_o``, ``syn_req_i``
     - 
     - syntax request channel, ``slp_syn_req_t``
   * - ``syn_rsp_valid_o``, ``syn_rsp_ready_i``, ``syn_rsp_o``
     - 
     - syntax response channel, ``slp_syn_rsp_t``

The AXI4 manager issues INCR bursts (AxBURST 01) of 16-byte beats (AxSIZE
4) of 1 to 16 beats that never cross a 4 KB boundary, with AxCACHE 0011 and
AxPROT 000. At most eight read bursts and eight write bursts are
outstanding. Every stream has its own ID, and responses of one ID must return
in order, while different IDs may interleave at beat granularity. An AW is
issued only once all of its W data is buffered, and W data never precedes its
AW by more than the interconnect accepts (the W beats of a burst follow its
AW in issue order). WSTRB marks the written bytes of partial slice-byte
beats, and is all ones on record and completion beats. RREADY and BREADY are
high in every cycle after a pin reset has ended (see Reset), a soft reset
included, because every read burst is issued only with buffer room for all of
its beats.

.. list-table:: AXI IDs
   :header-rows: 1
   :widths: 15 85

   * - ID
     - Stream
   * - 0
     - descriptor reads
   * - 1
     - table header and initial-state reads
   * - 2
     - slice byte reads (decoder)
   * - 3
     - record reads (encoder)
   * - 8
     - record writes (decoder)
   * - 9
     - slice byte writes (encoder)
   * - 10
     - completion record writes
   * - 11
     - saved context set writes

Reset
-----

The pin reset resets the whole engine, and the AXI4 interconnect must be
reset with it because outstanding transactions are abandoned. The engine's
logic leaves reset through two synchronizer stages for the pin reset and two
more for the engine reset. While ``rst_ni`` is low, ``pready_o``,
``axi_arvalid_o``, ``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_rready_o``,
``axi_bready_o``, ``syn_req_ready_o``, ``syn_rsp_valid_o`` and ``irq_o`` are
low. ``axi_rready_o`` and ``axi_bready_o`` rise in the third clock cycle
after ``rst_ni`` rises, and ``pready_o`` and ``syn_req_ready_o`` rise together
in the fifth. An APB access or a syntax request presented earlier waits and
completes in that cycle.

A soft reset (``CTRL.SOFT_RESET``) resets the engine without the
interconnect. The engine first drains the bus: it issues no new burst, sends
the W data of every issued burst, and accepts every outstanding R and B.
During the drain the syntax port accepts no new request and answers every
accepted request that has not yet been answered with ``RspAborted`` (a
response already presented keeps its payload until it is taken). When the
bus is idle and those responses have been taken, the engine resets all of
its logic except the AXI4 manager, which is then idle, and the ``BUS_HANG``
status bit. Only the bus drain is timed. For the cycles of that internal
reset (about four), ``pready_o``, ``syn_req_ready_o``, ``syn_rsp_valid_o``
and ``irq_o`` are low, as during a pin reset. ``axi_arvalid_o``,
``axi_awvalid_o`` and ``axi_wvalid_o`` are low because the drain has ended
every burst, and ``axi_rready_o`` and ``axi_bready_o`` stay high. No R beat
or B response can arrive in these cycles, because the drain ends only once
every issued burst has been answered. If the drain does not finish within
``BUS_TIMEOUT`` cycles, ``STATUS.BUS_HANG`` and ``IRQ_STATUS.BUS_HANG`` are
set instead, the engine stays in the drain, and only the pin reset clears
it.

After either reset every ring pointer is zero, the tables are invalid and
every register holds its reset value. After a soft reset
``IRQ_STATUS.SOFT_RESET_DONE`` is set. ``IRQ_ENABLE`` is 0 at that point,
so the host polls for it. The parser, like the interconnect, must be reset
with the pin reset, because responses it is owed are lost. Requests arriving on the syntax port
after a reset are answered ``RspAborted`` until a begin request matches a
job.

Registers
---------

The register block occupies 4 KB. An access to an offset not listed here
completes with ``pslverr_o`` high, reads zero and writes nothing. A write to
a read-only register completes without error and has no effect. Writes to
the base registers take effect for descriptors, completions and table loads
that start after the write, so the host changes them only while
``STATUS.BUSY`` is 0. Reserved
bits read zero and ignore writes. ``pready_o`` is high in the access phase of
every transfer (no wait states) except during reset.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x534C0100 (dec), 0x534C0101 (enc)
     - bit 0 is 1 in the encoder variant
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE, [1] SOFT_RESET (W1S), [2] ABORT (W1S), [3] TABLE_LOAD
       (W1S), [4] CMPL_ERR_CLEAR (W1S); W1S bits read 0 except SOFT_RESET,
       which reads 1 until the soft reset is complete
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] BUSY, [1] TABLES_VALID, [2] TABLE_LOADING, [3] SOFT_RESET, [4]
       BUS_HANG, [5] CMPL_ERR, [6] RUNNING, [11:8] CMPL_ERR_SLOT (the
       descriptor slot of the job whose completion write failed)
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] JOB_DONE, [1] JOB_ERROR, [2] CMPL_ERR, [3] BUS_HANG, [4]
       TABLE_DONE, [5] TABLE_ERROR, [6] SOFT_RESET_DONE
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x014
     - ``DESC_BASE_LO``
     - RW
     - 0
     - descriptor ring address [31:6]; bits [5:0] read 0
   * - 0x018
     - ``DESC_BASE_HI``
     - RW
     - 0
     - [7:0] address [39:32]
   * - 0x01C
     - ``DESC_TAIL``
     - RW
     - 0
     - [4:0] host write pointer, index [3:0] and wrap bit [4]
   * - 0x020
     - ``DESC_HEAD``
     - RO
     - 0
     - [4:0] engine read pointer
   * - 0x024
     - ``CMPL_BASE_LO``
     - RW
     - 0
     - completion ring address [31:5]; bits [4:0] read 0
   * - 0x028
     - ``CMPL_BASE_HI``
     - RW
     - 0
     - [7:0] address [39:32]
   * - 0x02C
     - ``CMPL_HEAD``
     - RO
     - 0
     - [4:0] engine write pointer
   * - 0x030
     - ``CMPL_TAIL``
     - RW
     - 0
     - [4:0] host read pointer
   * - 0x034
     - ``TABLE_BASE_LO``
     - RW
     - 0
     - table image address [31:4]; bits [3:0] read 0
   * - 0x038
     - ``TABLE_BASE_HI``
     - RW
     - 0
     - [7:0] address [39:32]
   * - 0x03C
     - ``WDOG_BASE``
     - RW
     - 20000
     - watchdog budget, cycles per job
   * - 0x040
     - ``WDOG_PER_BYTE``
     - RW
     - 64
     - watchdog budget, cycles per slice byte (decoder) or per byte of
       capacity (encoder)
   * - 0x044
     - ``WDOG_PER_BLOCK``
     - RW
     - 1024
     - watchdog budget, cycles per residual block
   * - 0x048
     - ``BUS_TIMEOUT``
     - RW
     - 65536
     - cycles an AXI transaction may stay outstanding; 0 disables the check
   * - 0x04C
     - ``JOB_COUNT``
     - RO
     - 0
     - completed jobs since reset, wrapping

``STATUS.BUSY`` is high while a descriptor is being read, a job is prepared,
runs or completes, or a table load runs, and also while ``CTRL.ENABLE`` is
set and the ring holds descriptors not yet read. ``CTRL.ENABLE`` gates only
the reading of descriptors: a job already read still runs or retires after
``ENABLE`` is cleared, so ``BUSY`` falls once it has completed. ``STATUS.RUNNING`` is high from a
job's start to its end on the syntax port.

``CTRL.ABORT`` ends the running job with ``ErrHostAbort``. With no job
running, it retires the head job if that job is prepared and waiting for its
begin, which then completes with ``ErrHostAbort`` and the ``NotRun`` flag, so
a host can remove a job that the parser will never begin. Otherwise it has
no effect and is not kept.

Descriptor ring
---------------

The ring holds 16 descriptors of 64 bytes at ``DESC_BASE``. The host writes a
descriptor at index ``DESC_TAIL[3:0]`` and then advances ``DESC_TAIL``. The
ring holds ``(DESC_TAIL - DESC_HEAD) mod 32`` descriptors that the engine has
not read. A write that would make that number larger than 16 is ignored. The
engine reads descriptors only while ``CTRL.ENABLE`` is set, one job ahead of
the running job, and advances ``DESC_HEAD`` after reading one, so the host may
then reuse that slot. The ring slot of a job (its index) is also the slot
that its bus transactions are charged to.

.. list-table:: Descriptor (``slp_desc_t``)
   :header-rows: 1
   :widths: 12 15 73

   * - Word
     - Bits
     - Field
   * - 0
     - [1:0]
     - standard: 0 H.264, 1 H.265
   * - 0
     - [3:2]
     - init type: H.264 0 for I slices and 1 to 3 for cabac_init_idc 0 to
       2; H.265 0 to 2 (initType)
   * - 0
     - [9:4]
     - slice QP used for context initialization, 0 to 51 (the host clips
       SliceQP)
   * - 0
     - [10]
     - field picture (H.264 only)
   * - 0
     - [11]
     - sign data hiding enabled (H.265 only)
   * - 0
     - [12]
     - ``INIT_SAVED``: initialize contexts from the saved set at the init
       address instead of the table image
   * - 0
     - [14:13]
     - number of 0x00 bytes that precede the slice data in the NAL unit (0
       to 2), for emulation prevention
   * - 0
     - [31:16]
     - job tag; must differ from the tags of the other jobs in the ring and
       of the two jobs before them (a sequence number serves)
   * - 1, 2
     - 
     - slice buffer address [31:0], [39:32] in word 2 bits [7:0]; any byte
       alignment
   * - 3
     - 
     - decoder: slice data length in bytes as stored (including
       emulation-prevention bytes); encoder: output capacity in bytes
   * - 4, 5
     - 
     - record buffer address, 16-byte aligned
   * - 6
     - 
     - decoder: record buffer capacity in bytes; encoder: length of the
       input record stream in bytes; a multiple of 16
   * - 7, 8
     - 
     - init address [31:0], [39:32] in word 8 bits [7:0]: the saved set
       read when ``INIT_SAVED`` is set, 512-byte aligned; ignored otherwise
   * - 9, 10
     - 
     - wavefront save address [31:0], [39:32] in word 10 bits [7:0]: where
       a ``SnapWpp`` snapshot is written, 512-byte aligned; ignored unless
       word 13 bit 0 is set
   * - 11, 12
     - 
     - dependent-slice save address [31:0], [39:32] in word 12 bits [7:0]:
       where a ``SnapDep`` snapshot is written, 512-byte aligned; ignored
       unless word 13 bit 1 is set
   * - 13
     - [0]
     - ``SAVE_WPP``: the job may take ``SnapWpp`` snapshots
   * - 13
     - [1]
     - ``SAVE_DEP``: the job may take ``SnapDep`` snapshots
   * - 13 to 15
     - 
     - other bits reserved, must be zero

The upper 24 bits of words 2, 5, 8, 10 and 12 are reserved. A descriptor
fails its checks, and its job completes with ``ErrDesc`` without running,
when the standard is above 1, the init type is above 3 (H.264) or 2
(H.265), the QP is above 51, the zero count is above 2, the record address
is not 16-byte aligned, the record length is not a multiple of 16, the field
flag is set for H.265 or the sign hiding flag for H.264, the decoder slice
length is 0, ``INIT_SAVED`` is set and the init address is not 512-byte
aligned, a save kind is enabled and its address is not 512-byte aligned, or
a reserved bit is set. Init type and QP are checked for every job, also
one with ``INIT_SAVED``. Saved sets serve H.264 jobs as well.

Table image
-----------

The engine holds no table values. Firmware builds a table image at
``TABLE_BASE`` and loads its header with ``CTRL.TABLE_LOAD``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Contents
   * - 0 to 255
     - rangeTabLPS: byte ``4 * pStateIdx + qRangeIdx``
   * - 256 to 319
     - transIdxMPS: byte ``256 + pStateIdx``
   * - 320 to 383
     - transIdxLPS: byte ``320 + pStateIdx``
   * - 384 to 1023
     - reserved, not read
   * - 1024 onward
     - 512 blocks of 512 bytes of initial context states, block
       ``{standard[0], init_type[1:0], slice_qp[5:0]}``; byte ``c`` of a
       block is the state of context ``c`` as ``{valMPS, pStateIdx}``

The image must hold the standards' rangeTabLPS, transIdxMPS and transIdxLPS
values (ITU-T H.264 Tables 9-44 and 9-45, which H.265 uses unchanged). Other
values are not supported.

A table load reads bytes 0 to 383 and builds the engine's extended rows. It
is accepted only while ``STATUS.BUSY`` is 0. Otherwise it is rejected and
``IRQ_STATUS.TABLE_ERROR`` is set. A job that reaches the head while a load
runs waits for it, and completes with ``ErrTablesInvalid`` only if the
tables are invalid with no load running. On success ``STATUS.TABLES_VALID`` and
``IRQ_STATUS.TABLE_DONE`` are set. A read error leaves the tables invalid and
sets ``TABLE_ERROR``. The initial-state block of each job is read when the job
is prepared, so the blocks may change between jobs.

H.264 blocks are indexed by the standard's ctxIdx (0 to 398). H.265 blocks
use the packed map below. Unused bytes are ignored.

.. list-table:: H.265 context map
   :header-rows: 1
   :widths: 45 15 15

   * - Syntax element
     - First index
     - Count
   * - sao_merge_left_flag and sao_merge_up_flag
     - 0
     - 1
   * - sao_type_idx_luma and sao_type_idx_chroma
     - 1
     - 1
   * - split_cu_flag
     - 2
     - 3
   * - cu_transquant_bypass_flag
     - 5
     - 1
   * - cu_skip_flag
     - 6
     - 3
   * - pred_mode_flag
     - 9
     - 1
   * - part_mode
     - 10
     - 4
   * - prev_intra_luma_pred_flag
     - 14
     - 1
   * - intra_chroma_pred_mode
     - 15
     - 1
   * - rqt_root_cbf
     - 16
     - 1
   * - merge_flag
     - 17
     - 1
   * - merge_idx
     - 18
     - 1
   * - inter_pred_idc
     - 19
     - 5
   * - ref_idx_l0 and ref_idx_l1
     - 24
     - 2
   * - mvp_l0_flag and mvp_l1_flag
     - 26
     - 1
   * - split_transform_flag
     - 27
     - 3
   * - cbf_luma
     - 30
     - 2
   * - cbf_cb and cbf_cr
     - 32
     - 5
   * - abs_mvd_greater0_flag
     - 37
     - 1
   * - abs_mvd_greater1_flag
     - 38
     - 1
   * - cu_qp_delta_abs
     - 39
     - 2
   * - transform_skip_flag (luma, chroma)
     - 41
     - 2
   * - last_sig_coeff_x_prefix
     - 43
     - 18
   * - last_sig_coeff_y_prefix
     - 61
     - 18
   * - coded_sub_block_flag
     - 79
     - 4
   * - sig_coeff_flag
     - 83
     - 42
   * - coeff_abs_level_greater1_flag
     - 125
     - 24
   * - coeff_abs_level_greater2_flag
     - 149
     - 6

Within each element the contexts follow the standard's ctxInc order for
initType 0, so index ``first + ctxInc`` holds context ``ctxInc``.

Syntax port
-----------

A request (``slp_syn_req_t``) is accepted when ``syn_req_valid_i`` and
``syn_req_ready_o`` are high. Every accepted request receives exactly one
response (``slp_syn_rsp_t``), in request order. The response echoes ``op`` and
gives ``status``: ``RspOk``, ``RspAborted`` (the request was not carried out)
or ``RspEnded`` (a terminate bin of 1 ended the job). A presented request
stays presented, unchanged, until it is accepted. The fields of a request
that its operation does not use are ignored.

The structs are packed with the first field in the most significant bits.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Struct
     - Fields and bits
   * - ``slp_syn_req_t`` (116 bits)
     - ``op`` [115:112], ``tag`` [111:96], ``ctx`` [95:87], ``count``
       [86:82], ``value`` [81:66], ``term`` [65:64], ``align`` [63],
       ``reinit`` [62], ``unit`` [61:41], ``resid`` [40:10], ``abort_code``
       [9:2], ``snap`` [1], ``save_end`` [0]
   * - ``slp_syn_rsp_t`` (30 bits)
     - ``op`` [29:26], ``status`` [25:24], ``value`` [23:8], ``cbf`` [7],
       ``sb_count`` [6:0]
   * - ``slp_unit_t`` (21 bits)
     - ``mb_x`` [20:12], ``left_avail`` [11], ``above_avail`` [10],
       ``intra`` [9], ``ipcm`` [8], ``skip`` [7], ``intra16x16`` [6],
       ``cbp`` [5:0]
   * - ``slp_resid_t`` (31 bits)
     - ``cat`` [30:28], ``blk_idx`` [27:24], ``c_idx`` [23:22],
       ``log2_size`` [21:19], ``scan_idx`` [18:17], ``tq_bypass`` [16],
       ``blk_tag`` [15:0]

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - op
     - Fields and decoder behavior
     - Encoder behavior and response
   * - ``SynBegin``
     - ``tag``. Held until the head job of the ring is ready. If the tag
       matches, the job starts and the response is ``RspOk``. Otherwise the
       response is ``RspAborted``, the head job is not touched, and every
       request up to the next begin is answered ``RspAborted``.
     - same
   * - ``SynRegular``
     - ``ctx``. One regular bin on context ``ctx``; ``value[0]`` returns it.
     - ``value[0]`` is the bin to code
   * - ``SynBypass``
     - ``count`` 1 to 16. Bypass bins; bin ``j`` in ``value[j]``.
     - ``value`` holds the bins
   * - ``SynTerminate``
     - ``term``, ``save_end``. A terminate bin, returned in ``value[0]``.
       Kind ``TermEndOfSlice`` (end_of_slice_flag,
       end_of_slice_segment_flag, end_of_sub_stream_one_bit) and
       ``TermPcm`` (I_PCM mb_type, pcm_flag) accept either value.
       ``TermMustEnd`` requires 1, and a 0 is ``ErrTermValue``. A 1 of
       ``TermEndOfSlice`` or ``TermMustEnd`` ends the job: the trailing data
       is checked and the response is ``RspEnded``. With ``save_end``, a 1
       of ``TermEndOfSlice`` first saves the dependent-slice set, as a
       ``SynSnapshot`` of kind ``SnapDep`` would.
     - ``value[0]`` is the bin; a 1 flushes the engine, and for the two end
       kinds ends the job once the last byte is sent
   * - ``SynUnit``
     - ``unit`` (``slp_unit_t``): macroblock column, left and above
       availability, intra, I_PCM, skip, cbp, Intra16x16. Sent before the
       residual requests of each H.264 macroblock, including skipped and
       I_PCM ones; ignored in H.265 jobs.
     - same
   * - ``SynResidual``
     - ``resid`` (``slp_resid_t``). One transform block. The response comes
       when the block is decoded and its records have passed the capacity
       check (see Coefficient records), with ``cbf`` and ``sb_count``.
     - the block is coded from the next record of the input stream; the
       response gives its ``cbf`` and ``sb_count``
   * - ``SynRaw``
     - ``count`` 0 to 16, ``align``, ``reinit``. After a ``TermPcm`` bin of
       1: skip to the byte boundary first if ``align``, read ``count`` raw
       bits (returned in ``value``, first bit most significant), then
       re-initialize the arithmetic decoder if ``reinit``.
     - ``value`` holds the bits; the engine pads to the byte boundary and
       re-initializes the same way
   * - ``SynSnapshot``
     - ``snap`` (``SnapWpp`` or ``SnapDep``). Copies the context states,
       after every earlier bin, and writes them to the job's save address
       of that kind (see Saved context sets). The response is ``RspOk``
       once the copy is complete.
     - same
   * - ``SynAbort``
     - ``abort_code``. Ends the job with ``ErrParserAbort``.
     - same

Without a running job, every request other than a begin is answered
``RspAborted``. A begin that arrives while a job runs ends that job with
``ErrRequest`` (the parser has moved on, so the job could never finish) and
is then handled as a begin. A request with a field outside its range
(``SynBypass`` count 0 or above 16, ``SynRaw`` count above 16, terminate kind
3, an operation code above 8, or an H.264 residual request before the job's
first unit request) ends the job with ``ErrRequest``. In the encoder a
``TermMustEnd`` request with value 0 is ``ErrTermValue`` and nothing is
coded. An initial offset of 510 or 511, found at a job's start or at the
re-initialization of a ``SynRaw``, is charged to the next request. That
request is answered ``RspAborted`` and is not counted in word 6, even if it
is a residual request, because the error belongs to no block. The begin or
the ``SynRaw`` itself is answered ``RspOk`` (the ``SynRaw`` with its bits). ``RspEnded`` is sent after the
trailing check (decoder) or after the last byte beat has been handed to the
write stream (encoder). Records left
unread in the encoder's input stream when the job ends are discarded without
an error. After an error the rest of the job's requests are answered
``RspAborted`` until the next begin. Residual requests queue inside the
engine, so the parser may send the next one before the previous response
arrives. A syntax bin request is carried out only after every earlier
residual block, because bins are coded in slice order. In the decoder it
also waits until the records of every earlier block have been checked
against the capacity (see Coefficient records), and so does a snapshot.

H.264 residual requests use ``cat`` 0 to 4, ``blk_idx`` (luma4x4BlkIdx for
categories 1 and 2, the 4x4 chroma block index 0 to 3 for category 4),
``c_idx`` (1 Cb, 2 Cr for categories 3 and 4) and ``blk_tag``. H.265 residual
requests use ``log2_size`` 2 to 5, ``c_idx`` 0 to 2, ``scan_idx`` (0
diagonal, 1 horizontal, 2 vertical), ``tq_bypass`` and ``blk_tag``. A
residual request with a field outside these ranges is ``ErrRequest``.
``blk_idx`` of categories 0 and 3 and ``c_idx`` of categories 0 to 2 are not
checked, but the decoder copies them into the record header and the encoder
compares them with the header, so a parser sends them as 0. H.264
coded_block_flag is part of the residual block, and its context comes from
the unit requests of the current, left and above macroblocks. H.265 cbf flags
belong to the transform tree, so the parser codes them as regular bins and
sends residual requests only for coded blocks.

Jobs
----

A job is one slice segment, or one substream where tiles or wavefront rows
split a slice. Jobs complete in submission order.

1. The engine reads the descriptor and checks it.
2. It prepares the job: it reads the job's initial states (the table
   image's block, or the saved set at the init address) into the idle
   context bank and starts reading its input (slice bytes or records).
3. The job is ready when its bank is complete, the tables are valid and the
   previous job has ended. A begin request with the job's tag then starts it.
4. The job ends at a terminate bin of 1 of an end kind after the trailing
   check (decoder) or the last output byte (encoder), or at its first error.
5. After every data write of the job, its saved-set writes included, has
   its B response, the engine writes
   the completion record, advances ``CMPL_HEAD``, sets ``IRQ_STATUS.JOB_DONE``
   and, for an error, ``JOB_ERROR``.

A job that fails before it runs completes with its error and the flag
``NotRun`` when it reaches the head, without a begin request. It fails
before it runs when an error is charged to it before its begin request is
accepted: a descriptor check, a read error on its descriptor, initial states
or input, or invalid tables. An error charged in the
cycle in which its begin is accepted, or later, aborts the running job
instead. A parser that sends a begin for a job that completed ``NotRun``
receives ``RspAborted``, and the next job is left alone.

The decoder writes its output at the record buffer address. When a
terminate bin of an end kind decodes 1, the last bit that the arithmetic
decoder read is the rbsp_stop_one_bit and must be 1. The bits after it up to
the byte boundary must be 0, and every later byte up to the slice length must
be 0x00 after emulation-prevention removal (cabac_zero_words). Otherwise the
job ends with ``ErrTrailing``, and the terminate request is answered
``RspAborted``. ``ErrSliceUnderrun`` is judged on the bits that committed
bins consume, so a clean slice never raises it.

Completion record
-----------------

Completion records of 32 bytes go to ``CMPL_BASE + 32 * CMPL_HEAD[3:0]``.

.. list-table:: Completion record (``slp_cmpl_t``)
   :header-rows: 1
   :widths: 10 15 75

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - job tag; undefined for a job whose descriptor read failed, which
       the host finds by its place in the ring because jobs complete in
       submission order
   * - 0
     - [23:16]
     - error code (``slp_err_e``), 0 for success
   * - 0
     - [31:24]
     - flags: [24] error, [25] overflow (encoder), [26] not run, [27]
       wavefront set written, [28] dependent-slice set written (each set
       when the job wrote at least one set of that kind and every burst of
       its sets of that kind had an OKAY response)
   * - 1
     - 
     - 0 when the job has no error; otherwise the byte position of the
       first error. Decoder: slice bytes (as stored)
       that hold bits consumed up to and including the failing step. For
       an H.265 level out of range the failing step is the last bin of the
       sub-block that holds the level, because the range is checked once
       the sub-block, and with it a hidden sign, is complete. An error in an
       earlier bin of that sub-block is reported instead. For
       ``ErrRecordOverflow`` the failing step is the last bin of the block
       that does not fit, or an earlier one when the record writer finds
       the overflow first (see Coefficient records).
       Encoder overflow: the capacity plus one, the position of the first
       byte that did not fit. Other encoder errors: the bytes produced when
       the error was detected, which trails the bins coded before the error
       by the engine's pipeline, so the value is informative only
   * - 2
     - 
     - decoder: slice bytes consumed; encoder: bytes produced, or the bytes
       needed when the overflow flag is set
   * - 3
     - 
     - record bytes written (decoder), or the record bytes consumed by the
       job's residual requests (encoder), which can be fewer than the
       descriptor's record length. After a record error the encoder count
       can include beats of later blocks that the engine read ahead before
       it found the error
   * - 4
     - 
     - regular bins
   * - 5
     - 
     - bypass bins
   * - 6
     - [15:0] / [31:16]
     - terminate bins / residual blocks, each saturating at 65535 (the
       index of the block in which the first error occurred is blocks - 1
       below that)
   * - 7
     - 
     - cycles from the cycle in which the begin starts the job (a begin can
       be accepted and held before that) to the cycle in which the job
       ends; at the port this is two more than the cycles from the begin's
       response to the response that ends the job, when the begin's response
       does not wait behind earlier responses

The ring holds 16 records. When ``CMPL_HEAD - CMPL_TAIL`` is 16 the finished
job waits and no new job starts until the host advances ``CMPL_TAIL``. A
``CMPL_TAIL`` write that would make ``(CMPL_HEAD - CMPL_TAIL) mod 32`` larger
than 16 (a tail ahead of the head) is ignored. An
error response to a completion write leaves ``CMPL_HEAD`` where it is, sets
``STATUS.CMPL_ERR`` with the job's descriptor slot in
``STATUS.CMPL_ERR_SLOT``, sets
``IRQ_STATUS.CMPL_ERR`` and holds further jobs until ``CTRL.CMPL_ERR_CLEAR``
is written, after which the record is written again.

Coefficient records
-------------------

Record streams are made of 16-byte beats. A block is a header beat
(``slp_rec_hdr_t``) followed, at the next addresses, by two beats for each
listed sub-block: sixteen signed 16-bit coefficients of one 4x4 sub-block in
raster order, coefficient ``n`` in bytes ``2n`` and ``2n+1`` of the pair.

.. list-table:: Header beat (``slp_rec_hdr_t``)
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - [3:0]
     - 0xB
   * - [4]
     - standard
   * - [5]
     - coded_block_flag
   * - [6]
     - cu_transquant_bypass_flag (H.265)
   * - [10:8]
     - H.264 category, or H.265 log2 size
   * - [14:11]
     - H.264 block index
   * - [16:15]
     - c_idx
   * - [18:17]
     - H.265 scan index
   * - [30:24]
     - number of listed sub-blocks (0 to 64)
   * - [47:32]
     - block tag of the residual request
   * - [127:64]
     - bitmap of listed sub-blocks, bit ``ys * (size / 4) + xs``
   * - others
     - reserved, zero

An H.264 block lists one sub-block when any coefficient is nonzero, with the
coefficient of scan position ``k`` at its raster position in the 4x4 block
(frame zigzag or field scan). AC categories (1 and 4) leave position 0 zero.
Chroma DC (category 3) puts coefficient ``k`` in slot ``k`` (0 to 3). An
H.265 block lists every sub-block that holds a nonzero coefficient, in
decoding order, which runs from the sub-block of the last position back to
sub-block 0. A block with ``cbf`` 0 is a header alone.

The decoder writes the header into the slot before the block's sub-blocks
after the block ends. Its record stream must fit the capacity, otherwise the
job ends with ``ErrRecordOverflow``. Whether a block fits is judged when its
last bin has been decoded, before any later bin, so the overflow comes ahead
of every error of a later request. The record writer also drops any beat
that would pass the capacity, and reports the overflow at once if a beat of
a block that does not fit reaches it before the block ends. A block is
answered only once every one of its beats, the header included, has been
checked against the capacity,
and a block that does not fit is answered ``RspAborted``. Later residual
blocks may already have been decoded by then, and are answered
``RspAborted`` as well. A job does not end before the records of all its
blocks have been checked. In a job that ends with an error, the records of
every block answered ``RspOk`` are complete, except after an error response
to a record write. That response can arrive after its block was answered,
because blocks are not held for B responses, and the host then discards the
job's records. Sub-block beats of a block not
answered ``RspOk`` (one still open when the job ends, or the one that does
not fit) can be written without its header, and word 3 of the completion
record then counts the header's slot, so a host reads the records of a
failed job only up to its last answered block. The encoder reads exactly the
descriptor's record length. A residual request with no record left is
``ErrRecordUnderrun``, a header whose fields disagree with the residual
request or with the standard is ``ErrRecordField`` (its block tag must equal
the request's, and its reserved bits are ignored), a listed sub-block
without a nonzero coefficient is ``ErrRecordEmpty``, and a block in which sign
hiding applies whose hidden sign disagrees with the parity of its levels is
``ErrSignParity``.

Encoder output
--------------

The encoder writes the slice data, with emulation-prevention bytes
inserted, from the slice buffer address. When the next byte would exceed the
capacity, it stops writing and codes to the end of the slice without
output. The job then completes with ``ErrStreamOverflow``, the overflow flag,
and the exact number of bytes needed in word 2. A slice that ends exactly at
the capacity completes normally.

Saved context sets
------------------

Stored context sets live in memory with their stream. A saved set has the
layout of an initial-state block of the table image: 512 bytes at a 512-byte
aligned address, byte ``c`` holding the state of context ``c`` as ``{0,
valMPS, pStateIdx}``. Every one of the 512 states is written as the active
bank holds it, including those of contexts that the standard does not use,
and bit 7 is ignored when a set is read. The engine keeps no set of its own
between jobs, so jobs of several streams may be interleaved in the ring in
any order.

A ``SynSnapshot`` request names its kind. ``SnapWpp`` is the wavefront
storage, which the parser takes after the second CTU of a row. ``SnapDep`` is
the dependent-slice storage, the states at the end of a slice segment. A
decoder parser learns that a segment ends only from the terminate bin, so it
sets ``save_end`` on the ``TermEndOfSlice`` request of
end_of_slice_segment_flag, and the engine saves the set when that bin is 1
(a terminate bin changes no context). The encoder parser may do the same or
send a ``SnapDep`` snapshot before the bin. The engine copies the active
context bank after every earlier bin, 16 states per cycle, and writes the
set to the job's save address of that kind as two 16-beat bursts with AXI
ID 11. A job may take any number of snapshots of either kind, each written
in full, in request order. A snapshot of a kind that the job's descriptor
does not enable ends the job with ``ErrSnapshotInvalid`` and is answered
``RspAborted``. No later request is carried out while the copy is taken. The
snapshot buffer holds one set and is free again once every W beat of that
set has been sent. In the decoder a snapshot that finds the buffer free is
answered 37 cycles after its acceptance or 35 cycles after the response to
the request before it, whichever is later. A decoder snapshot that finds the
buffer free and is sent right behind the begin first waits for the job's
initial offset to be checked, and is answered 39 or 40 cycles after the
begin's response. In the encoder a snapshot that finds the buffer free is
answered 37 cycles after its acceptance or at most 39 cycles after the
response before it, or at most 40 when that request is a ``SynRaw``,
whichever is later. The encoder answers a residual request once its last bin
is issued, so its snapshot first waits for the engine to code the bins
before it, and behind a ``SynRaw`` for the engine to finish the raw bits and
any re-initialization. Two snapshots at one point (a wavefront set and a
dependent-slice set after the second CTU of a row) hold the port for about
90 cycles, because the second waits for the first set's W beats. Encoder and
decoder otherwise behave alike.

A job whose descriptor sets ``INIT_SAVED`` reads its initial states from the
init address through the initialization path of the table image (ID 1,
eight states per cycle into the idle bank). The set it reads holds every
snapshot write of the jobs before it in the ring. The engine issues the
read once no snapshot write is buffered or waiting for its B response and
the running job, if any, enables no save kind at the init address. A job
that restores a set that the job just before it saves therefore starts
later than a table-image job. At 100 cycles of memory latency the delay is
about 170 cycles after the end of that job for a wavefront set taken in
mid-job, and about 300 cycles for a dependent-slice set saved at the job's
end, because the B response of its write comes first. The engine does not
forward a set from its write buffer.

A snapshot write is charged to the job that took it, and the job completes
only after every one of its snapshot writes has its B response. An error
response is ``ErrAxiWrite`` of that job. A snapshot burst that stays
outstanding for ``BUS_TIMEOUT`` cycles is ``ErrBusTimeout`` of that job
and stops counting as outstanding, so later jobs still run. A read error on
a saved set is ``ErrAxiRead`` of the job that reads it, which completes
``NotRun``. The completion flags ``wavefront set written`` and
``dependent-slice set written`` tell the host which sets a job left. The
engine does not record which job wrote a set and reads a set as memory
holds it. A job that restores a set whose writer lacks the flag (the writer
failed, was not run or never took the snapshot) decodes undefined data, and
so does every job chained after it, so the host discards them and restarts
the stream at its next independent slice segment, which uses the table
image.

A set must stay unchanged until every job that restores it has completed.
A host that may run a job again (after an encoder overflow, an abort or a
reset) gives each job its own save addresses, for example a ring of sets per
stream, because a job may overwrite the set it was initialized from. Save
addresses must not overlap the table image, the descriptor and completion
rings, or a slice or record buffer of a job in the ring, because reads of
those are not ordered against snapshot writes. The outcome of such an
overlap is undefined.

Resets leave sets in memory as they are. A pin reset abandons a set being
written. The soft reset drain sends the W data of every issued burst and
issues no new one, so a set whose bursts were not both issued is cut. A cut
set is undefined, and the host restarts that stream at its next
independent slice segment.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Condition
   * - 0x01
     - ``ErrArithRange``
     - after a renormalization the range is outside 256 to 510 or the offset
       is not below the range; also an initial offset of 510 or 511
   * - 0x02
     - ``ErrEgkPrefix``
     - H.264: a coeff_abs_level_minus1 suffix prefix of more than 14 ones;
       H.265: a coeff_abs_level_remaining prefix of more than 17 ones
   * - 0x03
     - ``ErrLastPos``
     - a last significant position outside the block
   * - 0x04
     - ``ErrLevelRange``
     - a coefficient outside -32768 to 32767
   * - 0x05
     - ``ErrSliceUnderrun``
     - the slice data runs out before the terminate bin that ends the job
   * - 0x06
     - ``ErrTrailing``
     - nonzero bits or bytes after the stop bit
   * - 0x07
     - ``ErrTermValue``
     - a ``TermMustEnd`` terminate bin decoded as 0
   * - 0x10
     - ``ErrAxiRead``
     - SLVERR or DECERR on a read of the job
   * - 0x11
     - ``ErrAxiWrite``
     - SLVERR or DECERR on a write of the job, a saved-set write included
   * - 0x12
     - ``ErrWatchdog``
     - the job exceeded its watchdog budget
   * - 0x13
     - ``ErrBusTimeout``
     - a transaction of the job stayed outstanding for ``BUS_TIMEOUT``
       cycles; ``STATUS.BUS_HANG`` and ``IRQ_STATUS.BUS_HANG`` are set as
       well, and the running job completes without waiting for the lost
       transaction if the write channel still works; later jobs still run,
       but the host must reset the engine and the interconnect with the pin
       reset before trusting them, because the lost transaction may still
       arrive
   * - 0x20
     - ``ErrDesc``
     - the descriptor failed its checks
   * - 0x21
     - ``ErrTablesInvalid``
     - the job reached the head while the tables were invalid
   * - 0x22
     - ``ErrSnapshotInvalid``
     - a ``SynSnapshot`` request of a kind that the job's descriptor does
       not enable
   * - 0x23
     - ``ErrRecordOverflow``
     - decoder records exceed the record capacity
   * - 0x24
     - ``ErrStreamOverflow``
     - encoder output exceeds the capacity; the job is not aborted and
       runs to its end
   * - 0x25
     - ``ErrRequest``
     - a residual request with fields outside their ranges
   * - 0x27
     - ``ErrParserAbort``
     - a ``SynAbort`` request
   * - 0x28
     - ``ErrHostAbort``
     - ``CTRL.ABORT`` while the job runs
   * - 0x29
     - ``ErrRecordField``
     - encoder input header inconsistent with its request
   * - 0x2A
     - ``ErrRecordEmpty``
     - encoder input lists a sub-block without a nonzero coefficient
   * - 0x2B
     - ``ErrSignParity``
     - encoder input violates the sign hiding parity
   * - 0x2C
     - ``ErrRecordUnderrun``
     - encoder residual request beyond the record length

The two prefix limits follow from the 16-bit coefficient range. An H.264
coefficient of magnitude at most 32768 needs a UEG0 suffix value of at most
32753, whose EG0 prefix has 14 ones. An H.265 remaining level of at most
32767 with cRiceParam 0 has a prefix of at most 17 ones, and a larger
cRiceParam needs fewer.

The watchdog counts the cycles of a running job in which a residual block
is being walked, except those in which the engine waits for memory data or
for a write buffer. Outside residual blocks every engine step answers a
parser request within a bounded number of cycles, so only a walk can run on
by itself. It fires when the count exceeds
``WDOG_BASE + WDOG_PER_BYTE * length + WDOG_PER_BLOCK * blocks``, where
length is word 3 of the descriptor and blocks the residual requests so far
(a 32-bit count).

When a later error ends an encoder job that has overflowed, the code is that
error, the overflow flag stays set, and word 2 holds the bytes counted up to
the error, which is then not the number of bytes needed. The overflow flag of
a failed encoder job is set exactly when word 2 exceeds the capacity.

Concurrent events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - ``DESC_TAIL`` written while the engine compares it
     - the engine uses the old or the new value in that cycle; either order
       is correct because a valid write only adds descriptors
   * - W1C of an ``IRQ_STATUS`` bit in the cycle the engine sets it
     - the bit stays set
   * - ``CTRL.TABLE_LOAD`` while ``STATUS.BUSY`` is 1
     - rejected with ``IRQ_STATUS.TABLE_ERROR``; the host clears
       ``CTRL.ENABLE`` and waits for ``STATUS.BUSY`` to fall first
   * - ``CTRL.TABLE_LOAD`` accepted, then ``CTRL.ENABLE`` set with
       descriptors in the ring
     - descriptors are read and prepared during the load, and the head job
       waits for the load to end
   * - ``CTRL.ABORT`` while a finished job's completion is being written
     - no effect on that job; the abort applies to a running job or a
       ready head job
   * - ``CTRL.ABORT`` and an engine error in the same cycle
     - the engine error is recorded (first error wins, engine sources
       ahead of the host)
   * - saved-set read of a job while a snapshot write to the same address
       has no B response yet
     - the read waits for the B response (see Saved context sets)
   * - snapshot write error while a later job runs
     - charged to the job that took the snapshot, whose completion waits
       for the response; the running job is not affected
   * - ``CTRL.ABORT``, an error or a soft reset during a snapshot copy
     - a copy that has started completes into the snapshot buffer; after
       an abort or error the set is written, and the soft reset drain
       discards a set whose bursts are not both issued; the request is
       answered ``RspAborted``
   * - ``CTRL.ABORT`` while the head job waits for its saved-set read
     - no effect, because the job is not yet prepared
   * - snapshot burst timed out after its job ended
     - ``ErrBusTimeout`` in that job's completion record
   * - descriptor ring full
     - a ``DESC_TAIL`` write beyond 16 descriptors is ignored
   * - completion ring full
     - the finished job waits, and no new job starts
   * - syntax request in the first cycle after a reset
     - accepted; a begin waits for a ready job, any other request is
       answered ``RspAborted``
   * - an error charged to the head job in the cycle its begin is accepted
     - the job starts and is aborted at once with that error
   * - AXI error for a prefetched job while another job runs
     - charged to the prefetched job, which completes ``NotRun``; the
       running job is not affected
   * - AXI write error on a completing job while the next job runs
     - recorded in the completing job's record
