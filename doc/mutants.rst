Mutants
=======

Thirty one-line faults were drawn once across the units by
``dv/mutants/draw.py``, which takes the lines with ``shuf`` (its random source
is a SHA-256 chain of a seed text) and picks each fault from a fixed operator
list, fifteen on lines that its pattern classes as control and fifteen as
data. The table ``dv/mutants/mutants.tsv`` holds, per row, the file and line,
the old text, the new text and the unit test that must catch it. It was
committed before any run, and rows leave it only if they do not build or
their line is gone.

``make mutants`` applies each row to its own copy of the tree with
``dv/mutants/apply.py`` (at the drawn line, or at the nearest line with the
drawn text if the file has moved) and runs the row's test. A failing verdict
of the test or its cycle watchdog kills the mutant. A build error, a
wall-clock time-out or a row whose text is gone fails the target.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed by the unit test named in the table
     - 28
   * - proved equivalent at the unit's ports
     - 1 (M16, ``make mutants-equiv``)
   * - waived
     - 0

Four rows survived the first run. M03, M10 and M23 are now killed by checks
added to the H.264 and AXI unit tests: a walk must not offer a bin request
while ``abort_i`` is high, a record command must be taken in the first cycle
after a drain, and the AW arbiter must alternate between streams that both
wait. M16 resets a flag that is read only in the last-position phase, which
every block reaches through a block start that clears it. The proof in
``dv/mutants/equiv/M16`` applies the row to a copy and shows with eqy that
``slp_hevc_dec_req`` keeps its ports, the loop that carries the argument
being proved from reset with the PDR engine (about nine minutes).

M15 left the table when its line went away, because the encoder record
stream now passes the packet gate of ``slp_job``. M05 survived once the
H.265 encoder walk stopped emptying its record packet after an abort, and is
killed again by a check that the walk is never idle while a block is under
way.
