Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds thirty one-line faults in
the RTL of the CABAC block and thirty in that of ``slp_rdo``. Each row gives the file and line, the kind (control or data), the
old text, the new text and the unit test that must catch the fault. The lines
are drawn by ``dv/mutants/draw.py``, which shuffles the candidate lines with
``shuf`` (its random source is a SHA-256 chain of a seed text) and takes the
first operator of a fixed list that the line contains. A line counts as
control when it names a valid, ready, state, start, end, abort, busy, idle,
pending, drop, done, last, full, empty or count signal, and as data
otherwise. Half of the rows are control and half are data.

The table is committed before any of its rows is run. A row leaves it only if
it does not build or its line is gone, and a later draw only adds rows. The
line number of a row follows its statement when the RTL moves, while the old
and new text stay exactly as drawn.

Units
-----

Lines of the CABAC block are drawn from the folders ``job``, ``err``,
``bits``, ``arith``, ``ctx``, ``avc``, ``hevc``, ``nbr`` and ``common`` of
``rtl/``, the script's default. The unit test
that owns a file is chosen by its name.

.. list-table::
   :header-rows: 1

   * - Files
     - Unit test
   * - ``slp_axi_*``
     - ``unit-axi``
   * - ``slp_job_*``, ``slp_err``
     - ``unit-job``
   * - ``slp_port_*``
     - ``unit-port``
   * - ``slp_arith_*``
     - ``unit-arith``
   * - ``slp_bits_*``
     - ``unit-bits``
   * - ``slp_ctx*``
     - ``unit-ctx``
   * - ``slp_avc_*``
     - ``unit-avc``
   * - ``slp_hevc_*``
     - ``unit-hevc``
   * - ``slp_nbr``
     - ``unit-nbr``
   * - ``slp_fifo``, ``slp_ram_2p``
     - ``unit-axi``
   * - ``slp_ram_1p``
     - ``unit-nbr``
   * - ``slp_rst_sync``
     - ``unit-job``

The wrappers in ``rtl/common`` were added to the draw together with M31.
They had not been candidates for M01 to M30. ``rtl/top`` is not drawn,
because ``slp_core`` and the two tops are exercised only by the top-level
tests and no unit test owns them. ``rtl/pkg`` and ``rtl/include`` hold only
types, constants and macros.

Running
-------

``make mutants`` applies each row to its own copy of the tree with
``dv/mutants/apply.py`` and runs the row's unit test there. The fault is
placed at the row's line, or at the line with the drawn text nearest to it.
A failing verdict of the test, one of its checks or an assertion kills the
mutant. A build error, a wall-clock time-out (600 s) or a row whose text is
gone fails the target, and so does a survivor that is neither proved nor
waived. ``MUTANT_JOBS`` sets how many copies run at once (4 by default).

A survivor can be proved equivalent with eqy. Its proof sits in
``dv/mutants/equiv/<id>``, with a ``prove.sh`` and a ``sources`` list of the
RTL that it reads. ``make mutants-equiv`` runs every proof. A proof first
deletes its row from ``dv/mutants/equiv/proved.tsv`` and writes it back only
when eqy passes, together with the date and a digest of the table row, the
proof folder and the listed sources. ``make mutants`` reports a survivor as
equivalent only when the recorded digest equals that of the current files,
so a proof that failed, was stopped or predates a change of its RTL does not
count. The proofs are long (M16 had no answer after 130 minutes) and run
outside ``make ci``.

A survivor that can be neither killed nor proved is waived in
``dv/mutants/waivers.tsv`` with its reason. At most two rows may be waived.

Results
-------

``make mutants`` on the current tree gives the following.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed by the unit test named in the table
     - 29
   * - proved equivalent
     - 0
   * - waived
     - 1 (M16)

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Kind
     - Result
   * - M01
     - ``slp_port_dec``
     - control
     - killed by ``unit-port``
   * - M02
     - ``slp_avc_dec_req``
     - control
     - killed by ``unit-avc``
   * - M03
     - ``slp_avc_enc``
     - control
     - killed by ``unit-avc``
   * - M04
     - ``slp_job_seq``
     - control
     - killed by ``unit-job``
   * - M05
     - ``slp_hevc_enc``
     - control
     - killed by ``unit-hevc``
   * - M06
     - ``slp_axi_wr_rec``
     - control
     - killed by ``unit-axi``
   * - M07
     - ``slp_hevc_enc_emit``
     - control
     - killed by ``unit-hevc``
   * - M08
     - ``slp_job``
     - control
     - killed by ``unit-job``
   * - M09
     - ``slp_hevc_dec_form``
     - control
     - killed by ``unit-hevc``
   * - M10
     - ``slp_axi_wr_rec``
     - control
     - killed by ``unit-axi``
   * - M11
     - ``slp_axi_wr_rec``
     - control
     - killed by ``unit-axi``
   * - M13
     - ``slp_arith_enc``
     - control
     - killed by ``unit-arith``
   * - M14
     - ``slp_hevc_dec_rec``
     - control
     - killed by ``unit-hevc``
   * - M16
     - ``slp_hevc_dec_req``
     - data
     - waived
   * - M17
     - ``slp_nbr``
     - data
     - killed by ``unit-nbr``
   * - M18
     - ``slp_hevc_enc_emit``
     - data
     - killed by ``unit-hevc``
   * - M19
     - ``slp_axi_wr_cmpl``
     - data
     - killed by ``unit-axi``
   * - M20
     - ``slp_hevc_enc_prep``
     - data
     - killed by ``unit-hevc``
   * - M21
     - ``slp_avc_dec``
     - data
     - killed by ``unit-avc``
   * - M22
     - ``slp_axi_wr_issue``
     - data
     - killed by ``unit-axi``
   * - M23
     - ``slp_axi``
     - data
     - killed by ``unit-axi``
   * - M24
     - ``slp_axi_wr_rec``
     - data
     - killed by ``unit-axi``
   * - M25
     - ``slp_axi``
     - data
     - killed by ``unit-axi``
   * - M26
     - ``slp_arith_dec``
     - data
     - killed by ``unit-arith``
   * - M27
     - ``slp_hevc_dec_req``
     - data
     - killed by ``unit-hevc``
   * - M28
     - ``slp_avc_dec``
     - data
     - killed by ``unit-avc``
   * - M29
     - ``slp_hevc_dec_rec``
     - data
     - killed by ``unit-hevc``
   * - M30
     - ``slp_axi_rd``
     - data
     - killed by ``unit-axi``
   * - M31
     - ``slp_port_snap``
     - control
     - killed by ``unit-port``
   * - M32
     - ``slp_avc_enc``
     - control
     - killed by ``unit-avc``

Survivors
---------

Four rows survived the first run. M03, M10 and M23 are killed by checks
added to the H.264 and AXI unit tests: a walk must not offer a bin request
while ``abort_i`` is high, a record command must be taken in the first cycle
after a drain, and the AW arbiter must alternate between streams that both
wait. M05 survived once the H.265 encoder walk stopped emptying its record
packet after an abort, and is killed again by a check that the walk is never
idle while a block is under way.

M16 sets ``y_prefix_ended_q`` at reset instead of clearing it. The flag is
read only in the last-position phase, and every block enters that phase
through a block start that clears it, as does a flush, so no test can see the
fault.
It was proved equivalent with eqy on the earlier request walk, but that
proof no longer passed once the walk was restructured into registered
candidate states and a late pick. The loop that carries the argument
(``state_q``, the candidates, the pick and the requests formed from them) was
left unmatched, while the ports of the flattened form and context instances,
which are other names of the loop's nets, stayed matched. Their ``rst_ni``
became a free cut point, so the loop started from any state rather than from
reset, and eqy found the partition of ``bin_req_valid_o`` unequal (an earlier
run also reported 48 bits of ``desc_q``). Those ports are now left unmatched
too.

M16 stays waived. The proof ran on the release RTL (``make mutants-equiv``,
three jobs, beside the layouts and other work) for 130 minutes and was then
stopped without an answer. By then it had proved 456 of its 2,517
partitions and found none unequal. The partitions left are those whose logic
reaches the unmatched loop of the walk, which each take the whole loop into
a property-directed proof, and three of them had run for over an hour each.
An earlier run on the RTL before the split and the renames ended the same
way after 18 minutes, at 449 partitions.

Removed rows and later draws
----------------------------

M15 left the table when its line went away, because the encoder record
stream now passes the packet gate of ``slp_job``.

The refactoring of the RTL into a shared core, a shared syntax port front
end, a shared write burst issuer and split files left the text of every
other row in place, so no further row was removed. The rows of M02, M09 and
M12 were updated when their lines moved into ``slp_avc_dec_req``,
``slp_hevc_dec_form`` and ``slp_axi_report``. The owed-beat reset of M22
moved with the burst issuer into ``slp_axi_wr_issue``, and its row now names
that file.
Every row's line number was brought up to date. This matters for M04 and
M22, whose text also appears elsewhere in their old files, where the nearest
match would have been a different statement (a reset branch).

Later renaming of the signals of the H.264 walks, the syntax port and the
arithmetic engines changed the text of M13 and M28, and M31 moved with the
snapshot copy into ``slp_port_snap``. Each of these rows still plants the
same fault on the renamed or moved line.

M31 was drawn to bring the table back to thirty rows, with the seed text
``slipway-cabac mutants, second draw``::

   dv/mutants/draw.py "slipway-cabac mutants, second draw" 30 dv/mutants/mutants.tsv

The script adds rows of each kind until half of the total stand as control
and half as data. With fourteen control rows and fifteen data rows standing,
it drew one control line.

M12 left the table when BREADY stopped depending on the error reports of
``slp_axi_report``, because its line no longer holds an operator. M32 was
drawn in its place with the seed text ``slipway-cabac mutants, third
draw``::

   dv/mutants/draw.py "slipway-cabac mutants, third draw" 30 dv/mutants/mutants.tsv

Again fourteen control rows and fifteen data rows stood, so it drew one
control line.

Rate-distortion engine
----------------------

``slp_rdo`` has thirty rows of its own, M33 to M64, drawn from ``rtl/rdo``
with the unit list of the script set to ``rdo``. The package holds only types
and constants, and the top level ``slp_rdo`` is exercised only by the
top-level tests, so neither is drawn. The other files belong to these unit
tests.

.. list-table::
   :header-rows: 1

   * - Files
     - Unit test
   * - ``slp_rdo_cost``, ``slp_rdo_cost_rows``, ``slp_rdo_store``
     - ``unit-rdo_cost``
   * - ``slp_rdo_port``, ``slp_rdo_port_queue``
     - ``unit-rdo_port``
   * - ``slp_rdo_pick``
     - ``unit-rdo_pick``
   * - ``slp_rdo_mem``, ``slp_rdo_mem_wr``, ``slp_rdo_mem_age``
     - ``unit-rdo_mem``
   * - ``slp_rdo_regs``
     - ``unit-rdo_regs``

The thirty rows were drawn once every unit and its unit test had landed and
passed, from the committed tree, with the seed text ``slp_rdo mutants, first
draw``::

   dv/mutants/draw.py "slp_rdo mutants, first draw" 30 dv/mutants/mutants.tsv rdo

With a unit list the script counts only the standing rows of those units, so
it drew fifteen control and fifteen data rows. The table was committed before
any of them ran. The lines of M50 (``slp_rdo_mem_age``) and M54
(``slp_rdo_mem``) were rewritten in the memory unit before the first run, so
both rows left the table, and M63 and M64 were drawn in their place with the
seed text ``slp_rdo mutants, second draw``. Both removed rows were data rows,
so both new ones are data rows.

Every unit's share is in ``MUTANT_UNITS`` of the Makefile (``rdo_cost``,
``rdo_port``, ``rdo_pick``, ``rdo_mem`` and ``rdo_regs``), because each unit
test passed before the draw.

The first run left three survivors:

* M43 made ``slp_rdo_port`` report a stall cause only in cycles where the
  group stream had neither valid nor ready, so a cycle held by the cost
  engine had no cause. The request port's unit test now checks that every
  cycle without a group has exactly one cause.
* M36 made the port abort and re-arm the walk whenever a setup, save or
  decision begin closed an open candidate, even with no record due. When the
  candidate before it had ended cleanly and the walk was still issuing its
  block, that block was cut short. The unit test now closes a candidate with
  a setup right behind a 32x32 block of the candidate before it, with the
  group stream held back, and the earlier candidate's groups and result must
  stay complete.
* M60 runs the copy loop of ``slp_rdo_mem_wr`` once past the beat. The extra
  pass reads a state beyond the beat and writes bits beyond the data word,
  which elaboration drops, so the netlist is unchanged. Its eqy proof in
  ``dv/mutants/equiv/M60`` matches every net by name and passes in about a
  minute.

``make mutants`` on the slp_rdo share then gives the following.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Kind
     - Result
   * - M33
     - ``slp_rdo_mem_wr``
     - control
     - killed by ``unit-rdo_mem``
   * - M34
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port``
   * - M35
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port``
   * - M36
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port`` (new check)
   * - M37
     - ``slp_rdo_pick``
     - control
     - killed by ``unit-rdo_pick``
   * - M38
     - ``slp_rdo_port_queue``
     - control
     - killed by ``unit-rdo_port``
   * - M39
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port``
   * - M40
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port``
   * - M41
     - ``slp_rdo_store``
     - control
     - killed by ``unit-rdo_cost``
   * - M42
     - ``slp_rdo_pick``
     - control
     - killed by ``unit-rdo_pick``
   * - M43
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port`` (new check)
   * - M44
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port``
   * - M45
     - ``slp_rdo_regs``
     - control
     - killed by ``unit-rdo_regs``
   * - M46
     - ``slp_rdo_mem``
     - control
     - killed by ``unit-rdo_mem``
   * - M47
     - ``slp_rdo_port``
     - control
     - killed by ``unit-rdo_port``
   * - M48
     - ``slp_rdo_mem``
     - data
     - killed by ``unit-rdo_mem``
   * - M49
     - ``slp_rdo_store``
     - data
     - killed by ``unit-rdo_cost``
   * - M51
     - ``slp_rdo_port``
     - data
     - killed by ``unit-rdo_port``
   * - M52
     - ``slp_rdo_cost_rows``
     - data
     - killed by ``unit-rdo_cost``
   * - M53
     - ``slp_rdo_cost``
     - data
     - killed by ``unit-rdo_cost``
   * - M55
     - ``slp_rdo_port_queue``
     - data
     - killed by ``unit-rdo_port``
   * - M56
     - ``slp_rdo_mem``
     - data
     - killed by ``unit-rdo_mem``
   * - M57
     - ``slp_rdo_port``
     - data
     - killed by ``unit-rdo_port``
   * - M58
     - ``slp_rdo_port``
     - data
     - killed by ``unit-rdo_port``
   * - M59
     - ``slp_rdo_port_queue``
     - data
     - killed by ``unit-rdo_port``
   * - M60
     - ``slp_rdo_mem_wr``
     - data
     - proved equivalent
   * - M61
     - ``slp_rdo_port_queue``
     - data
     - killed by ``unit-rdo_port``
   * - M62
     - ``slp_rdo_port``
     - data
     - killed by ``unit-rdo_port``
   * - M63
     - ``slp_rdo_port_queue``
     - data
     - killed by ``unit-rdo_port``
   * - M64
     - ``slp_rdo_port``
     - data
     - killed by ``unit-rdo_port``

No slp_rdo row is waived.
