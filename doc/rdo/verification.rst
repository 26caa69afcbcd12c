slp_rdo verification
====================

``slp_rdo`` is verified at its ports against a cost model written from the
slp_rdo interface specification. The model extends the reference model of
the CABAC block (``slp_model_pkg``), whose encoder supplies the bins, the
state transitions and the context sets, so a candidate's R, the best
candidate of a decision and the base after a commit all come from the model.
The testbench never reads a value from the design to predict another. Every
test ends with ``PASS <name>`` or ``FAIL <name>: <first error>``, and a run
without its own ``PASS`` line, a missing tool, a crash or a time-out included,
is a failure.

Testbench
---------

The testbench is module-based SystemVerilog with tasks and runs in the
simulator and in Verilator, with assertions on and from random register
contents, as the CABAC testbench does. ``tb_rdo`` is the top level. A test
is chosen with ``+TEST=<name>`` and seeded with ``+SEED=<n>``, and it ends
with ``PASS <name>`` or ``FAIL <name>: <first error>``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Role
   * - ``tb_rdo``
     - ``slp_rdo``, the AXI4 memory model (``slp_tb_axi_mem``) and the APB4
       host (``slp_tb_apb_host``) of the CABAC testbench, the request driver,
       the result monitor and the environment. The pin reset resets the
       memory model and both streams with the design. It checks that the
       outputs stay low in reset and for two cycles after it, the AXI IDs,
       AxCACHE, AxPROT and WSTRB, and ends a run at its cycle limit
       (``+CYCLES``) or after 200,000 cycles without an item taken or a
       result while results are owed.
   * - ``slp_rdo_tb_req``
     - plays request items from a queue with random gaps, or held for
       stretches like the bus channels; it drops its queue in reset.
   * - ``slp_rdo_tb_rsp``
     - takes results with random ``rsp_ready_i`` and stretches of it held
       low, checks that a result stays unchanged until it is taken, and
       compares every result in order with the model's expected list.
   * - ``slp_rdo_tb_env``
     - the host: the table image in memory and its load, items sent to the
       model and the request driver together (``send``), waiting for every
       result (``drain``), setups, saves, sets written into memory
       (``put_set``) and compared with an expected set (``check_set``),
       random decisions, and the registers compared with the model
       (``check_registers``).
   * - ``slp_rdo_tb_pkg``
     - stream settings, the translation of model items into request
       payloads (with random values in the bits that a payload does not
       name when a test asks for it), and the candidate generator, which
       builds each candidate both as items and as a job script of the
       CABAC encoder model.

The cost model (``slp_rdo_model`` in the reference model package) gives the
expected results of every item when the item is sent, so the expected list
is complete before the design answers. A candidate's bins come from the
model's encoder walks, and the chain, partition and wavefront tests also
code the winning candidates with the CABAC encoder model and compare its
states with the sets that ``slp_rdo`` saves. Register checks accept any
bin count between the bins of clean candidates and that figure plus every
bin of the candidates that ended with an error. A block whose records list
an empty sub-block adds the bins that its walk codes before that
sub-block, which are found by walking the block twice with different
coefficients in the empty sub-block and keeping the bins the two walks
share.

Each test module binds itself into ``tb_rdo`` from its own file, waits for
the run to start and claims the test name in its ``run`` task, so a module
is added without a change to the top level. A run whose name no module
claims, or that two modules claim, fails. Each test module has a make
fragment in ``dv/rdo/tests/`` that adds its file to ``RDO_TEST_FILES`` and
its tests to ``RDO_TESTS``. ``make rdo-model-check`` runs the model's own
check (single-bin costs against the image, the bins of random candidates
against the CABAC encoder and decoder models, the neighbor flags of H.264
units against a real row of macroblocks, and R independence).
``make rdo-ci`` runs it and every test of the list in the simulator, with
results in ``build/rdo/sim/<test>.res``, and ``make rdo-vl`` runs the list
in Verilator under ``build/rdo/vl/``.

Tests
-----

Functional tests check costs, decisions and the base.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - What it checks
     - Covers
   * - ``rdo_smoke``
     - the ID register, one decision of each standard, a save and the
       registers
     - rate and cost
   * - ``rdo_single_bins``
     - every state and outcome as a one-bin candidate
     - rate and cost
   * - ``rdo_bypass_term``
     - bypass counts 1 to 16 and both terminate values, alone and mixed
       with regular bins
     - rate and cost
   * - ``rdo_same_ctx``
     - runs of bins on one context, and dense blocks whose flags share a
       context, with no gap between items
     - two bins of one group
   * - ``rdo_rd1``
     - a one-group candidate followed by a candidate on the same context,
       inside a decision and across decisions that commit and that do not
     - RD1
   * - ``rdo_random``
     - random decisions of both standards with every block size, scan and
       category, random commits and setups, and noise in unused payload
       bits
     - rate and cost
   * - ``rdo_avc_neighbors``
     - H.264 units whose left and above flags differ, with own flags from
       earlier decisions
     - RD4
   * - ``rdo_backpressure``
     - results held for long stretches, a slow bus, and saves and setups
       among decisions
     - result order
   * - ``rdo_chain_hevc``, ``rdo_chain_avc``
     - chains of committed decisions, with the base read back through saves
       and compared with the CABAC encoder model's states
     - commit and merge
   * - ``rdo_commit_hold``
     - a committing decision, empty decisions (begin and end only) and then
       a decision whose first bin is on a context the first one wrote, all
       with no gap between items; one-bin candidates, up to five empty
       decisions, chains of commits and candidates with blocks, with the
       base read back through saves
     - commit and merge
   * - ``rdo_avc_own_flags``
     - H.264 decisions taken block by block through the 16 luma blocks of
       a macroblock, each unit item carrying in ``own`` the
       coded_block_flags that the committed winners before it produced and
       noise in the flags of blocks not yet committed, partial
       coded_block_pattern values, and trial decisions that do not commit
     - own flags
   * - ``rdo_partition``
     - a 32x32 CU unsplit against four 16x16 CUs through saves and setups
     - RD2
   * - ``rdo_wavefront``
     - wavefront rows run by ``slp_rdo`` alone, each from the set saved after
       the second CTU of the row above
     - RD5
   * - ``rdo_perf``
     - H.265 16x16 and 32x32 candidates at QP 22 statistics with 100-cycle
       memory; bins per cycle, cycles between candidates and stall causes
     - throughput

The tests below check errors, framing, resets and the exchange of sets with
``slp_cabac_enc``. Each error is followed by a clean decision whose results
equal the model's, so every test also shows that the error cost at most the
decision it fell in. A test also fails on any assertion of the design.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - What it checks
     - Covers
   * - ``rdo_err_stray``
     - every op from candidate begin to decision end outside a decision;
       every op from regular bin to candidate end inside a decision and
       outside a candidate; op codes 12 to 15 outside a decision, inside a
       decision and inside a candidate; each is dropped as
       ``RdoErrStray``, and the decision it falls in answers that status
       with no commit. A stray item in a decision that already holds an
       error, and a closer after a stray item, keep the earlier status
     - RD3, framing table
   * - ``rdo_err_framing``
     - a missing candidate end (a candidate begin inside a candidate), a
       missing decision end (a decision begin, setup or save inside a
       decision), a decision end inside a candidate, a setup, save and
       decision begin inside an open candidate, and the 257th candidate
       of a decision; results, statuses and commits from the model
     - RD3, framing table
   * - ``rdo_err_candidate``
     - a decision with no candidate and one whose every candidate fails
       (``RdoErrNoValid``); a decision begun with the tables invalid and with
       the base invalid;
       contexts 399 and 155 and 511 in each standard; bypass counts 0 and
       17 to 31; residual items with every field out of range; an H.264
       residual item before the candidate's first unit
     - candidate errors table
   * - ``rdo_err_record``
     - a non-record item before the last record of a block, a record that
       no residual item expects, H.265 header fields that disagree with the
       residual item (magic, tag, standard, size, scan, bypass, an uncoded
       block with and without the beats of its sub-blocks behind it, a
       sub-block outside the block), a listed sub-block with no nonzero
       coefficient, a sign hiding parity violation, and H.264 blocks with a
       coefficient in an unused slot, an empty listed block, ``cbf`` 0 with
       a listed block and a header of another block
     - candidate errors table
   * - ``rdo_walk_error_next``
     - a candidate whose last block fails late (its last listed sub-block
       empty in both standards, or a sign hiding parity violation in the DC
       sub-block of an H.265 block), followed directly by a candidate that
       opens with a block of the same size; the first answers the error and
       the second the model's clean result
     - candidate errors table
   * - ``rdo_err_setup``
     - setup fields out of range and ``source`` 3, unaligned saved-set and
       save addresses, a setup while the tables are invalid, a save while
       the base is invalid (nothing written), the check order of a setup
       that fails two checks, and a setup that changes nothing after a
       failed check
     - memory-side errors table
   * - ``rdo_err_axi``
     - SLVERR and DECERR on a set read (base invalid, later decisions
       answer ``RdoErrBase``), and on a save's write (the base is unchanged
       and saved again clean); an error on a table load (tables invalid,
       ``TABLE_ERROR``), and a table load while items are in flight
       (rejected, tables kept)
     - memory-side errors table
   * - ``rdo_err_bus_timeout``
     - a set read of 1,500 cycles with ``BUS_TIMEOUT`` at 0 (no time-out);
       a save write, a set read and a table load that memory never answers,
       with ``BUS_TIMEOUT`` at 400; the result ``RdoErrBusTimeout`` or
       ``TABLE_ERROR``, ``BUS_HANG`` in status, interrupt and ``irq_o``, then
       setups that read and saves answered without a bus access, a
       ``SrcKeep`` setup and a decision that still run, a rejected table
       load, and the pin reset that clears the hang
     - memory-side errors table
   * - ``rdo_err_counters``
     - ``FIRST_ERROR`` code and tag over a sequence of errors, its clear
       and a new capture, ``ERROR_COUNT``, ``DECISION_COUNT``,
       ``CANDIDATE_COUNT`` and the three bin counters against the model,
       ``COUNT_CLEAR``, and ``irq_o`` as ``ERROR`` is enabled, cleared and set
       again
     - registers
   * - ``rdo_result_hold``
     - a save and a setup behind a decision whose results are held issue no
       burst for 1,500 cycles; then 40 decisions of six one-bin candidates
       with the result stream held
       until the request stream stops with items left, ``req_ready_o`` low
       and ``STATUS.BUSY`` set, then released in random stretches; every
       result equals the model's
     - concurrent events table
   * - ``rdo_save_setup``
     - a save and a setup from the same address with the save's write
       responses held for 2,000 cycles and memory written only at the
       responses; the setup's read waits for them and its decision is
       costed from the saved set. A decision behind a save whose responses
       are held is taken whole while its results wait behind the save's
     - concurrent events table, RD2
   * - ``rdo_err_saturate``
     - J at and above 2^32 − 1 from the distortion and from λ·R, R of
       exactly 2^32 and one bin below it, and two candidates of equal J
     - rate and cost
   * - ``rdo_table_base``
     - ``TABLE_BASE`` written while a load runs (the load keeps its base),
       and between a load and an initial-state setup (the setup reads the
       blocks at the new base), with a second image whose costs and
       initial states differ; a table load whose ``CTRL`` write meets a
       decision begin taken in the same cycle (rejected, or run first where
       the block holds the item back)
     - concurrent events table
   * - ``rdo_load_race``
     - a ``CTRL.TABLE_LOAD`` write placed in the cycle that a setup, a
       keeping setup, a save, a decision begin or a stray item is taken,
       and one cycle after the first four; a load while a decision is
       open, with and without an open candidate. Each load is rejected
       with ``TABLE_ERROR`` and ``FIRST_ERROR`` code ``RdoErrTableLoad``,
       the tables stay valid and every result equals the model's
     - concurrent events table, table image section
   * - ``rdo_reset_decision``, ``rdo_reset_load``, ``rdo_reset_save``
     - three pin resets each in mid-decision, in mid-table load and in
       mid-save, with the memory model and both streams reset with it;
       outputs low in reset and for two cycles after it, an APB read of
       ``ID`` and a setup presented in the first cycle after reset that wait
       until the third and then complete (the setup answers
       ``RdoErrTables``), every register at its reset value apart from that
       error, and a clean decision after a new table load
     - reset section
   * - ``rdo_cross``
     - ``slp_rdo`` and ``slp_cabac_enc`` in a top level of their own
       (``tb_rdo_cross``) over one memory model, which the test hands to one
       block at a time with the bus idle because both read sets with ID 1
       and write them with ID 11. In each standard, and once more in H.265,
       ``slp_rdo`` commits two decisions and saves its base, an encoder job
       of syntax bins starts from that set and takes a wavefront snapshot,
       and ``slp_rdo`` restores the snapshot, commits a decision and saves
       again. Checked are both saved sets of ``slp_rdo`` against the cost
       model, the encoder's completion record, slice bytes and snapshot
       against the CABAC encoder model started from the cost model's base,
       and the candidates costed from the encoder model's snapshot
     - RD5

Running the tests
-----------------

``make rdo-ci`` (part of ``make test``) runs every test of the list in the
simulator and ``make rdo-vl`` in Verilator. The error, reset and
cross-block tests are added to the list by ``dv/rdo/tests/err.mk``, which
also holds the rules of ``rdo_cross``: its file list is the encoder's and
``slp_rdo``'s with each file once, and Verilator builds it as a binary of its
own under ``build/rdo/vl-cross/``. One test runs with ``make
build/rdo/sim/<test>.res``, and ``BUILD=<folder>`` moves the results and
logs.

Cover points
------------

Each cover point is reached by the test named beside it.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Reached by
   * - framing states (idle, decision open, candidate open) and every
       transition between them, each by every item that can cause it
     - ``rdo_err_stray``, ``rdo_err_framing``
   * - every status code of a setup, save, candidate and decision result
     - the error tests
   * - all three overlays claimed, and a candidate begin that waits for an
       overlay
     - ``rdo_result_hold`` (one-bin candidates back to back), not visible
       at the ports
   * - a committed merge, and a commit withheld by an error
     - ``rdo_err_framing``, ``rdo_err_stray``
   * - a save and then a setup on one address
     - ``rdo_save_setup``
   * - result backpressure with the result queue full
     - ``rdo_result_hold``
   * - a bus timeout on a read and on a write
     - ``rdo_err_bus_timeout``
   * - every item op inside and outside decisions and candidates
     - ``rdo_err_stray``, ``rdo_err_framing``

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Covered by
   * - RD1
     - ``rdo_rd1``
   * - RD2
     - ``rdo_partition`` and ``rdo_save_setup``
   * - RD3
     - ``rdo_err_stray`` and ``rdo_err_framing``, each error followed by a
       clean decision equal to the model's
   * - RD4
     - ``rdo_avc_neighbors``
   * - RD5
     - ``rdo_wavefront`` for ``slp_rdo`` alone, and ``rdo_cross`` for sets
       exchanged with ``slp_cabac_enc``
