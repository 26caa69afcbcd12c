Neighbor line buffer
====================

``slp_nbr`` keeps eleven coded_block_flag bits for each of 512 macroblock
columns, the bottom row of the last macroblock coded in that column. The
flags of columns 2k and 2k+1 share word k of a 256 x 32 single-port memory
behind ``slp_ram_1p``, which maps to the ASAP7 macro. Column 2k is held in
bits [10:0] of the word and column 2k+1 in bits [26:16]. The macro has no
write mask, so a word is changed only as a whole.

Access rule
-----------

The unit holds one word in a register. The first request that names a word
reads it from the memory into the register. Later reads and writes of the
same word are served from the register. The register is written back once:

* when column 2k+1 is written, in the same cycle;
* when a request names another word and the held word has a change not yet
  written back, before that request is taken;
* in the cycle after ``job_end_i`` or ``job_start_i``, after which no word
  is held.

A read of a word with a pending write is therefore served from the register,
and a written word never carries a stale half. In the walk's order (write the
previous macroblock, then read the column above the next one) each word is
read once and written once per macroblock row. A picture one macroblock wide
keeps its word in the register for the whole job.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Function
   * - ``req_i``
     - in
     - a request is offered while ``rd`` or ``wr`` is set; ``col`` names the
       column and ``flags`` the value of a write; ``rd`` and ``wr`` must not
       both be set
   * - ``req_ready_o``
     - out
     - the request is taken in a cycle where it is high; it depends on
       ``req_i`` (low while another word must be written back first)
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - the flags of a read, in the cycle after the read was taken
   * - ``job_start_i``, ``job_end_i``
     - in
     - write back a changed word and drop the held one
   * - ``idle_o``
     - out
     - no memory read, response or write-back is pending; a held word with a
       change does not count, because it is written at the job's end

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Cycles until the request is taken
   * - word held, or no word changed
     - 0
   * - another word changed and held
     - 1 (write-back)
   * - the cycle after a word was read from the memory
     - 1 (no request is taken while the word is loaded)
   * - ``job_start_i`` or ``job_end_i`` high
     - 2 (that cycle and the write-back after it)

A write to a word that is not held reads the word first and merges the new
half, so any order of requests gives the last value written to each column.
The memory is not reset. After a reset the flags of every column are
undefined until the column is written, which the walks never read because a
slice only reads columns above its own macroblocks.

Verification
------------

The unit test ``dv/unit/nbr`` compares every read with a behavioral array of
the last value written to each column. It runs the walk's access pattern on
pictures 1, 2, 3, 45 and 512 macroblocks wide and on random widths, with
slices that start at a row start or in mid-row, and random sequences of reads
and writes. A monitor on the memory port fails the test when a word is
written with a half that differs from that column's last write, or when a
word is read from the memory while the register holds a change to it. A reset
in mid-job followed by requests in the first cycles after it is included.
