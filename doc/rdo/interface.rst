slp_rdo interface specification
===============================

``slp_rdo`` estimates the rate of candidate codings for an encoder's mode
decision. The mode decision sends the bins and transform blocks of each
candidate on a request stream. ``slp_rdo`` costs every bin with the context
state that the CABAC encoder would hold at that point, advances the states
as the encoder would, and returns each candidate's rate R and cost
J = D + λ·R on a result stream, followed by the decision's best candidate.
A committing decision then copies the best candidate's states into the base
set, so the states stay live from one decision to the next. Sets are saved
to memory and restored from it in the layout that ``slp_cabac_enc`` writes.

The block is usable alone. It shares with ``slp_cabac_enc`` only the table
image and the saved-set layout in memory, and it instantiates the encoder
walks (``slp_hevc_enc``, ``slp_avc_enc``) from the same source files. Package
``slp_rdo_pkg`` defines every type named here.

Ports
-----

Every port is synchronous to ``clk_i`` (333 MHz in the reference flow).

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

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
     - AXI4 manager, 128-bit data, 40-bit address, 4-bit ID, with the
       signals and widths of the CABAC block's manager
   * - ``irq_o``
     - out
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     -
     - request stream, one ``slp_rdo_req_t`` item per cycle
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     -
     - result stream, ``slp_rdo_rsp_t``

The AXI4 manager issues INCR bursts of 16-byte beats (AxSIZE 4) of 1 to 16
beats that never cross a 4 KB boundary, with AxCACHE 0011 and AxPROT 000.
Reads use ID 1 and writes ID 11, and responses of one ID return in order.
Every read burst is issued only with room for all of its beats, so
``axi_rready_o`` is high in every cycle after reset. ``axi_bready_o`` is high
in every cycle after reset as well. A write burst's AW is issued only once
all of its W data is buffered. WSTRB is all ones.

Requests
--------

An item is taken when ``req_valid_i`` and ``req_ready_o`` are high. Field
``op`` (``slp_rdo_op_e``) names the item and ``data`` holds its payload,
laid out as the payload type of the table. Bits a payload does not name are
ignored. A request is ``{op, data}`` (``op`` in bits [131:128]), and each
payload is packed from data bit 0 in the order of its fields below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Payload
     - Fields and data bits
   * - ``slp_rdo_setup_t``
     - ``standard`` [1:0], ``slice_qp`` [7:2], ``init_type`` [9:8],
       ``sign_hiding`` [10], ``field_pic`` [11], ``source`` [13:12],
       ``addr`` [53:14]
   * - ``slp_rdo_save_t``
     - ``addr`` [39:0]
   * - ``slp_rdo_dec_t``
     - ``tag`` [15:0], ``lambda`` [39:16], ``commit`` [40]
   * - ``slp_rdo_cand_t``
     - ``distortion`` [31:0]
   * - ``slp_rdo_regular_t``
     - ``ctx`` [8:0], ``value`` [9]
   * - ``slp_rdo_bypass_t``
     - ``count`` [4:0], ``value`` [20:5]
   * - ``slp_rdo_term_t``
     - ``value`` [0]
   * - ``slp_rdo_unit_t``
     - ``unit`` [20:0] (``slp_unit_t``), ``above`` [31:21], ``left``
       [42:32], ``own`` [69:43]
   * - ``slp_rdo_resid_t``
     - ``resid`` [30:0] (``slp_resid_t``)

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - ``op``
     - Payload
     - Fields
   * - ``ItemSetup`` (0)
     - ``slp_rdo_setup_t``
     - ``standard`` (0 H.264, 1 H.265), ``slice_qp`` 0 to 51, ``init_type``
       (0 to 3 for H.264, 0 to 2 for H.265), ``sign_hiding`` (H.265 only),
       ``field_pic`` (H.264 only), ``source`` (``SrcInit`` initial-state
       block of the table image, ``SrcSaved`` the saved set at ``addr``,
       ``SrcKeep`` the base as it is), ``addr`` 512-byte aligned
   * - ``ItemSave`` (1)
     - ``slp_rdo_save_t``
     - ``addr``, 512-byte aligned
   * - ``ItemDecBegin`` (2)
     - ``slp_rdo_dec_t``
     - ``tag``, ``lambda`` (unsigned, 8 fraction bits), ``commit``
   * - ``ItemCandBegin`` (3)
     - ``slp_rdo_cand_t``
     - ``distortion`` D, unsigned
   * - ``ItemRegular`` (4)
     - ``slp_rdo_regular_t``
     - ``ctx`` and the bin ``value``
   * - ``ItemBypass`` (5)
     - ``slp_rdo_bypass_t``
     - ``count`` 1 to 16, bin ``j`` in ``value[j]``
   * - ``ItemTerminate`` (6)
     - ``slp_rdo_term_t``
     - the bin ``value``
   * - ``ItemUnit`` (7)
     - ``slp_rdo_unit_t``
     - H.264 only: ``unit`` (``slp_unit_t`` of the syntax port, ``mb_x``
       ignored), ``above`` and ``left`` neighbor flags, ``own`` flags
   * - ``ItemResidual`` (8)
     - ``slp_rdo_resid_t``
     - ``resid`` (``slp_resid_t``), with the fields and ranges of a
       ``SynResidual`` request of the CABAC syntax port
   * - ``ItemRecord`` (9)
     - 128 bits
     - one 16-byte beat of a coefficient record, in the format of the CABAC
       block's record streams
   * - ``ItemCandEnd`` (10)
     - none
     -
   * - ``ItemDecEnd`` (11)
     - none
     -

A decision is a decision begin, any number of candidates and a decision
end. A candidate is a candidate begin, its bins, units, residual blocks and
records in coding order, and a candidate end. Candidates are numbered from
0 in arrival order within their decision, and a decision holds at most 256.

Each residual item is followed directly by its records: the header beat,
then two beats for each sub-block listed in the header (bits [30:24]). A
block with ``cbf`` 0 has the header alone. The records are coded as the
CABAC encoder codes the records of its input stream, so the record rules of
the CABAC interface specification apply (field checks, listed sub-blocks
with a nonzero coefficient, the sign hiding parity).

In an H.264 setup, the first residual item of a candidate must follow a unit
item of that candidate. A unit item carries the macroblock's own fields, as
a ``SynUnit`` request does, the neighbor flags that a line buffer would
otherwise supply, and the coded_block_flags of the macroblock's blocks that
earlier decisions have already coded (``own``, ``slp_avc_own_t`` layout),
so a decision taken block by block inside one macroblock sees the blocks
before it. A unit item takes effect after every block before it in request
order. Unit items of a candidate in an H.265 setup are ignored.

.. list-table:: Neighbor flags of a unit item
   :header-rows: 1
   :widths: 14 43 43

   * - Bit
     - ``above``: bottom row of the macroblock above
     - ``left``: right column of the macroblock on the left
   * - [3:0]
     - luma blocks 10, 11, 14, 15
     - luma blocks 5, 7, 13, 15
   * - [5:4]
     - Cb AC blocks 2, 3
     - Cb AC blocks 1, 3
   * - [7:6]
     - Cr AC blocks 2, 3
     - Cr AC blocks 1, 3
   * - [8]
     - luma DC
     - luma DC
   * - [9]
     - Cb DC
     - Cb DC
   * - [10]
     - Cr DC
     - Cr DC

Each neighbor flag is the neighbor block's coded_block_flag with I_PCM, skip
and the coded_block_pattern of that macroblock already applied. The ``own``
flags are raw: bits [15:0] luma blocks 0 to 15 (luma4x4BlkIdx), [16] luma
DC, [17] Cb DC, [18] Cr DC, [22:19] Cb AC blocks 0 to 3 and [26:23] Cr AC
blocks 0 to 3. The walk applies the unit's own I_PCM, skip and
coded_block_pattern to them, and writes the flag of every block it codes
into them, as it does without a unit item. A flag of a block that the
candidate itself codes is replaced when that block is coded. The walk takes a
flag only where the unit's ``left_avail`` or ``above_avail`` is set, and
otherwise uses the unit's ``intra`` bit, as the standard's rule for an
unavailable neighbor gives.

Rate and cost
-------------

A regular bin of value ``b`` on a context in state ``{valMPS, σ}`` costs
``cost(σ, b != valMPS)`` from the table image. The context then advances as
in the CABAC encoder: ``σ`` becomes ``transIdxMPS[σ]`` for an MPS, and
``transIdxLPS[σ]`` for an LPS, which also inverts ``valMPS`` where ``σ`` is
0. Two bins of one context in one candidate see the state after the first.
A bypass bin costs 4096 (one bit). A terminate bin of value ``v`` costs the
table image's terminate cost of ``v`` and changes no context.

R is the sum of the costs of a candidate's bins, in units of 1/4096 bit. It
saturates at 2^32 − 1. J is ``D + floor(lambda · R / 2^20)``, which is
D + λ·R with λ = ``lambda`` / 256 and R in bits. J saturates at 2^32 − 1.
The result's ``saturated`` bit is set where either sum saturated. Every R
and J equals the reference model's exactly.

Each candidate starts from the base set. Its bins read and update states of
its own, so a candidate's R does not depend on the candidates before it.
Among the candidates of a decision whose status is ``RdoOk``, the one of
strictly least J is the best, so a tie keeps the earlier candidate. A
decision with ``commit`` set whose status is ``RdoOk`` copies the states of
its best candidate into the base before any later decision is costed. After
a committed decision the base equals the states of the CABAC encoder after
coding the best candidate's bins from the same starting set.

Results
-------

Every setup, save, candidate and decision gets exactly one result, and
results leave in request order. A candidate's result follows its candidate
end, or the item that closed it. A decision's result follows the results of
its candidates.

.. list-table:: Result (``slp_rdo_rsp_t``)
   :header-rows: 1
   :widths: 14 86

   * - Field
     - Value
   * - ``kind``
     - ``RspSetup``, ``RspSave``, ``RspCandidate`` or ``RspDecision``
   * - ``tag``
     - the decision's tag; 0 for setups and saves
   * - ``index``
     - the candidate's index, or the best candidate's index of a decision;
       0 otherwise
   * - ``status``
     - ``slp_rdo_err_e``, ``RdoOk`` on success
   * - ``saturated``
     - R or J saturated (candidate), or those of the best candidate
       (decision)
   * - ``committed``
     - decision only: the best candidate's states went into the base
   * - ``rate``, ``cost``
     - R and J of the candidate, or of the best candidate of a decision

The result is 100 bits wide, packed with the first field of the table in the
most significant bits: ``kind`` [99:98], ``tag`` [97:82], ``index`` [81:74],
``status`` [73:66], ``saturated`` [65], ``committed`` [64], ``rate``
[63:32], ``cost`` [31:0].

A candidate whose status is not ``RdoOk`` reports ``rate``, ``cost`` and
``saturated`` as 0. A decision whose status is not ``RdoOk`` still reports
its best candidate, if it has one, but commits nothing. A decision with no
candidate of status ``RdoOk`` reports index, rate and cost 0, and status
``RdoErrNoValid`` unless an earlier error already set its status.

The requester must take results independently of ``req_ready_o``. A setup or
save is carried out only once every earlier result has been taken, so a
requester that waits for ``req_ready_o`` before it reads results will stall
both streams.

Setup and save
--------------

A setup sets the standard, the sign hiding and field flags for later
candidates, and loads the base. ``SrcInit`` reads the initial-state block
``{standard[0], init_type[1:0], slice_qp[5:0]}`` of the table image, at
``TABLE_BASE + 1024 + 512 * block``. ``SrcSaved`` reads the saved set at
``addr``. ``SrcKeep`` leaves the base unchanged. The base is read as 32
beats. Bit 7 of each byte is ignored. The setup's result follows once the
base is complete. No item after the setup is taken until then.

A save writes the base as 512 bytes at ``addr``, byte ``c`` holding context
``c`` as ``{0, valMPS, pStateIdx}``, as two 16-beat bursts. The data written
is the base after every earlier decision has merged. Items after the save
are held only while the base is copied into the write buffer (32 cycles).
Later decisions then run, and the save's result is sent once both write
responses have arrived. Results of later items wait behind it, so the order
of results holds.

The layout is that of a CABAC saved context set, so ``slp_cabac_enc`` can
start a job from a set that ``slp_rdo`` saved and the reverse. The system
must order a ``slp_cabac_enc`` snapshot write before the setup that reads
that set. ``slp_rdo`` orders its own accesses:

* a setup or save waits until every earlier item has its result taken from
  the result stream, so it sees every earlier merge;
* a setup's read is issued only after the write responses of every earlier
  save have arrived, so a save and a later setup from one address meet in
  that order;
* a decision's first bin is costed only after the merge of every earlier
  committing decision;
* a setup's fields are checked in the order field ranges, address
  alignment, tables valid. A setup that fails a check changes nothing.
  ``field_pic`` set with H.265 and ``sign_hiding`` set with H.264 are field
  range errors;
* a save's checks are made in the order address alignment, bus hang, base
  valid.

Framing and stray items
-----------------------

Every begin gets exactly one end result, so one stray or missing item costs
at most the decision it falls in.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Item and where it arrives
     - Outcome
   * - setup, save or decision begin inside an open decision
     - an open candidate is closed with ``RdoErrClosed``, then the
       decision with ``RdoErrClosed`` unless it already holds an error,
       and no commit; the item is then carried out
   * - candidate begin inside an open candidate
     - the open candidate is closed with ``RdoErrClosed``; the new one
       begins
   * - decision end inside an open candidate
     - the candidate is closed with ``RdoErrClosed``, then the decision
       ends with status ``RdoErrClosed`` and no commit
   * - any item other than setup, save or decision begin outside a decision;
       any item other than a begin or a decision end inside a decision and
       outside a candidate; an item with ``op`` above 11 anywhere; the 257th
       candidate begin of a decision, which first closes an open candidate
       with ``RdoErrClosed``
     - dropped and counted as an ``RdoErrStray`` error; inside a decision
       the decision's status becomes ``RdoErrStray`` unless it already
       holds an error, so it commits nothing

Candidate errors
----------------

The first error of a candidate sets its status. Record checks are made as
each record beat arrives, so the first failing beat sets the status, also
when the block's records are later cut short. The candidate's later items
are dropped up to its end, which is carried out, or to the item that closes
it. The walk is aborted where it holds a block of the candidate, and the
candidate's states are discarded. A walk takes a block of the next candidate
only once every record of the candidates before it has passed the walk's
checks, so an abort never discards a block of another candidate.

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Case
     - Status
   * - the decision began while the tables were invalid
     - ``RdoErrTables``
   * - the decision began while the base was invalid
     - ``RdoErrBase``
   * - a regular bin on a context at or above the map size of the standard
       (399 for H.264, 155 for H.265)
     - ``RdoErrCtxRange``
   * - a bypass count of 0 or above 16, a residual item with a field out of
       range, an H.264 residual item before the candidate's first unit item
     - ``RdoErrField``
   * - an item other than a record before the last record of a residual
       item, or a record that no residual item expects
     - ``RdoErrRecordOrder``
   * - a record header whose fields disagree with the residual item or the
       standard
     - ``RdoErrRecordField``
   * - a listed sub-block with no nonzero coefficient
     - ``RdoErrRecordEmpty``
   * - a sign hiding parity violation
     - ``RdoErrSignParity``

Every candidate of a decision that began with the tables or the base
invalid answers that status, and so does the decision.

Errors of the memory side
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - setup with a field out of range, or ``source`` 3
     - ``RdoErrField``
   * - setup from a saved set, or save, at an address that is not 512-byte
       aligned
     - ``RdoErrAddress``
   * - setup while the tables are invalid
     - ``RdoErrTables``
   * - save while the base is invalid
     - ``RdoErrBase``, nothing written
   * - AXI SLVERR or DECERR on a base read
     - ``RdoErrAxiRead``; the base is invalid
   * - AXI error response on a save's write
     - ``RdoErrAxiWrite``; the base is unchanged
   * - a burst outstanding for ``BUS_TIMEOUT`` cycles
     - the setup or save answers ``RdoErrBusTimeout`` (a timed-out base
       read leaves the base invalid), ``STATUS.BUS_HANG`` and
       ``IRQ_STATUS.BUS_HANG`` are set; from then on every setup that reads
       and every save answers ``RdoErrBusTimeout`` without a bus access,
       whether the base is valid or not, and table loads are rejected,
       until the pin reset
   * - AXI error response on a table load
     - tables invalid, ``IRQ_STATUS.TABLE_ERROR``
   * - a table load burst outstanding for ``BUS_TIMEOUT`` cycles
     - tables invalid, ``IRQ_STATUS.TABLE_ERROR``, and the bus hang as
       above; the load ends, so requests are taken again

Table image
-----------

``slp_rdo`` reads the table image of the CABAC block. A table load
(``CTRL.TABLE_LOAD``) reads bytes 256 to 643 of the header, as 25 beats from
``TABLE_BASE + 256``, and builds the cost rows. Bytes 384 to 643 are
reserved for the CABAC block and hold the costs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Contents
   * - 256 to 319
     - transIdxMPS: byte ``256 + pStateIdx``
   * - 320 to 383
     - transIdxLPS: byte ``320 + pStateIdx``
   * - 384 to 639
     - cost of a regular bin: 16-bit little-endian at ``384 + 4 * σ + 2 *
       outcome``, outcome 0 for the MPS and 1 for the LPS, in units of
       1/4096 bit
   * - 640 to 643
     - cost of a terminate bin of value 0 at 640 and of value 1 at 642
   * - 1024 onward
     - initial-state blocks as in the CABAC block

A load is accepted only while ``STATUS.BUSY`` is 0, no request item is taken
in the cycle of the ``CTRL`` write, and the bus has not hung. Otherwise it
is rejected and ``IRQ_STATUS.TABLE_ERROR`` is set. The
tables are invalid from the start of a load until it succeeds, when
``STATUS.TABLES_VALID`` and ``IRQ_STATUS.TABLE_DONE`` are set. While a load
runs ``req_ready_o`` is low. The load uses the ``TABLE_BASE`` held at its
start, and a setup from the initial-state blocks uses the ``TABLE_BASE``
held when it is carried out.

Registers
---------

The register block occupies 4 KB. An access to an offset not listed
completes with ``pslverr_o`` high, reads zero and writes nothing. A write to
a read-only register completes without error and has no effect. Reserved
bits read zero. ``pready_o`` is high in the access phase of every transfer
except during reset. Counters saturate at 2^32 − 1 and are cleared by
``CTRL.COUNT_CLEAR``.

.. list-table::
   :header-rows: 1
   :widths: 9 20 8 12 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x534C0200
     -
   * - 0x004
     - ``CTRL``
     - W1S
     - 0
     - [0] TABLE_LOAD, [1] COUNT_CLEAR; both read 0
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] BUSY, [1] TABLES_VALID, [2] TABLE_LOADING, [3] BASE_VALID, [4]
       BUS_HANG
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] TABLE_DONE, [1] TABLE_ERROR, [2] ERROR, [3] BUS_HANG
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x014
     - ``TABLE_BASE_LO``
     - RW
     - 0
     - table image address [31:4]; bits [3:0] read 0
   * - 0x018
     - ``TABLE_BASE_HI``
     - RW
     - 0
     - [7:0] address [39:32]
   * - 0x01C
     - ``BUS_TIMEOUT``
     - RW
     - 65536
     - cycles a burst may stay outstanding; 0 turns the check off
   * - 0x020
     - ``FIRST_ERROR``
     - RO, W1C
     - 0
     - [7:0] code, [8] VALID (write 1 to clear the capture), [31:16] tag
       of the decision the error fell in, 0 outside a decision
   * - 0x024
     - ``ERROR_COUNT``
     - RO
     - 0
     - error events
   * - 0x028
     - ``DECISION_COUNT``
     - RO
     - 0
     - decision results sent
   * - 0x02C
     - ``CANDIDATE_COUNT``
     - RO
     - 0
     - candidate results sent
   * - 0x030
     - ``REGULAR_COUNT``
     - RO
     - 0
     - regular bins costed
   * - 0x034
     - ``BYPASS_COUNT``
     - RO
     - 0
     - bypass bins costed
   * - 0x038
     - ``TERM_COUNT``
     - RO
     - 0
     - terminate bins costed

``STATUS.BUSY`` is 1 while a decision is open, an item or result is in
flight, a setup or save has not had its result taken, or a table load runs.
The error events are the dropped stray items, the results whose status is
not ``RdoOk``, and the failed or rejected table loads (code
``RdoErrTableLoad``). Each sets ``IRQ_STATUS.ERROR`` and counts once in
``ERROR_COUNT``. ``FIRST_ERROR`` captures the first while ``VALID`` is 0. Of
events in one cycle it takes the table, setup or save event first, then the
stray item, then the result. The bin counters count every bin that the cost
engine costs. For a stream in which no candidate ends with an error they
equal the bins of the items, and a candidate that ends with an error adds
between none and all of the bins of its items before the error.

A register event wins over a host write in the same cycle: an
``IRQ_STATUS`` bit set in the cycle of its W1C stays set, an error event in
the cycle of a ``FIRST_ERROR`` clear is captured, and a counter cleared by
``COUNT_CLEAR`` in the cycle of an increment holds that increment. The C register header is ``sw/include/slp_rdo_regs.h``.

Reset
-----

There is one clock and one active-low asynchronous pin reset. The AXI4
interconnect and the requester of the request and result streams must be
reset with it, because outstanding transactions and owed results are
abandoned. While ``rst_ni`` is low and until the synchronized reset is
released, ``pready_o``, ``axi_arvalid_o``, ``axi_rready_o``,
``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_bready_o``, ``req_ready_o``,
``rsp_valid_o`` and ``irq_o`` are low. They are free to rise from the third
cycle after ``rst_ni`` rises, and an APB access or request presented earlier
waits for ``pready_o`` or ``req_ready_o``. After reset the tables and the
base are invalid, no decision is open, every overlay is clear and every
register holds its reset value. Memory keeps its contents, and a set being
written when reset asserted is undefined.

Concurrent events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events meeting on one resource
     - Outcome
   * - a save and a later setup from the same address
     - the setup reads the saved set
   * - a committing decision and any later decision
     - the later decision's bins are costed on the merged base
   * - a setup or save behind open decisions
     - the open decision is closed (see framing), and the setup or save
       waits for every earlier result to be taken
   * - a decision's result and a save before it
     - the save's result first, because results keep request order
   * - two bins of one group on one context
     - one state write, the state after both bins
   * - a table load command while items are in flight, or in the cycle an
       item is taken
     - rejected with ``TABLE_ERROR``
   * - a write to ``TABLE_BASE`` while a load runs
     - the running load keeps its base
   * - a result held by ``rsp_ready_i`` low
     - later results queue behind it and, when the queue is full, the
       request stream stops; nothing is lost
