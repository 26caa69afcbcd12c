Bit window and packer
=====================

``slp_bits_dec`` turns the job's slice packet into a window of payload bits
for the decoder engine. ``slp_bits_enc`` turns the encoder engine's bit words
into slice bytes. Both handle emulation prevention and count the slice bytes
as stored, including the emulation-prevention bytes.

Decoder bit window
------------------

The window is built in four steps, each with its own registers:

1. A hold register keeps the unused bytes of the last beat taken, aligned to
   byte 0.
2. Up to four stored bytes per cycle, the hold first and then the beat at
   the input, pass through emulation-prevention removal. A 0x03 byte is
   removed when it follows two 0x00 bytes, and the zero count then starts
   again. The count at the slice start is ``job_cfg_i.zero_prefix``.
3. The remaining payload bytes enter an eight-byte ring (the stage). Each
   byte carries a flag that a removed 0x03 came just before it.
4. Up to four payload bytes per cycle move from the stage into an 88-bit
   store, as many as the store has room for. Its first 64 bits are
   ``win_bits_o``, so a full window is still shown after the largest take.

The stage is refilled when it holds four bytes or fewer, which is decided
from its registered level. A beat is taken when the hold is empty or can be
emptied in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - first payload bits in the window, the first beat waiting
     - third cycle after ``job_start_i``
   * - stored bytes into removal
     - up to 4 per cycle
   * - payload bytes into the store
     - up to 4 per cycle, and at least 3 whenever fewer than 65 bits are
       stored and the stage has them
   * - sustained take without emulation-prevention bytes
     - 24 bits per cycle, the window never below 24 bits after the prefill
   * - latest arrival of ``win_take_i``
     - about 2.4 ns after the clock edge (synthesis of the unit alone, slow
       corner)

``win_take_i`` reaches only the 25-way shift into the store, the count, the
bit position, the shift of the byte flags and a five-bit add in the byte
counter. Every refill decision is made from registers, so the take never
waits for the data path. The byte counter keeps its upper 27 bits incremented
in advance in a register of their own, and the carry of the short add selects
them.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Value
   * - ``win_count_o``
     - bits in the store, at most 64
   * - ``win_final_o``
     - the last beat of the packet has been taken, the hold and the stage
       are empty and at most 64 bits are stored
   * - ``win_bitpos_o``
     - bits taken since the slice start, modulo 8
   * - ``byte_pos_o``
     - stored bytes up to and including the last one that holds a taken bit
   * - ``stream_bytes_o``
     - ``byte_pos_o``, and the packet length once the trailing check has
       passed
   * - ``starved_o``
     - the job's packet is not complete, fewer than 32 bits are stored, the
       hold and the stage are empty and no beat of the packet is offered
   * - ``idle_o``
     - the job's packet is complete (or ended by an abort) and the hold,
       the stage and the store are empty

With *P* payload bits taken and payload byte *k* stored at offset
*index(k)* from the slice start, ``byte_pos_o`` is 0 for *P* = 0 and
*index(ceil(P/8) - 1)* + 1 otherwise. A take advances both byte counts at
the clock edge, so they show the takes of earlier cycles. The packet length
in ``stream_bytes_o`` includes a 0x03 that ends the packet after the last
payload byte. Note that ``idle_o`` can rise while a job runs, once every
bit of a complete packet has been taken.

Packets and aborts
~~~~~~~~~~~~~~~~~~

The stream carries only the running job's own packet, because the packet
gate of ``slp_job`` drops every other one. The unit takes no beat before
``job_start_i``. ``abort_i`` empties the hold, the stage and the store at
the end of its first cycle and ends the packet there, since the gate
withholds the rest of an aborted job's packet, so ``idle_o`` is high from
the next cycle. ``job_start_i`` wins over ``abort_i`` in the same cycle, so
an abort held until the start of the next job does not touch that job.
``job_start_i`` may come only while ``idle_o`` is high. Beats with ``err``
set are used like any other, because the job has already been charged with
the error.

Trailing check
~~~~~~~~~~~~~~

``trail_check_i`` starts the check in the next cycle. The window keeps the
last bit taken in a register beside the store, and at the first evaluation
that bit is the rbsp_stop_one_bit. The check then alternates two cycles. The
first finds the bits to take, which are the bits up to the byte boundary and
at most two whole bytes, ending at the first byte that holds a one. The second takes them. While the packet is incomplete the
check waits for data. A take on ``win_take_i`` is still allowed in the first
cycle of the check, which then starts a cycle later, but not afterwards.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Ports
   * - pass
     - every bit of the packet is taken and was 0, ``trail_done_o`` pulses
       in the next cycle and ``stream_bytes_o`` then holds the packet length
   * - fail
     - the byte with the first one is taken, ``err_o`` carries
       ``ErrTrailing`` in the next cycle with ``byte_pos_o`` counting up to
       and including that byte, and ``trail_done_o`` pulses one cycle later
   * - stop bit 0
     - as a fail, at the byte that holds the stop bit, whatever follows it
   * - abort
     - the check stops and neither output pulses

Decoder checks
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``slice_beat_hold``, ``slice_beat_stable``
     - a beat offered stays, unchanged, until it is taken
   * - ``beat_in_lanes``, ``empty_beat_is_last``
     - ``lo + count`` is at most 16, and only a last beat is empty
   * - ``take_within_window``, ``take_at_most_max``
     - outside an abort the take never exceeds ``win_count_o`` or
       ``TakeMax``
   * - ``no_take_in_trail``, ``no_trail_restart``
     - no take while the check takes bits, and no second
       ``trail_check_i`` during a check
   * - ``start_when_idle``
     - ``job_start_i`` only while ``idle_o`` is high
   * - ``store_tail_clear``, ``store_in_range``, ``stage_in_range``,
       ``hold_in_range``
     - internal invariants

Encoder packer
--------------

A 128-bit accumulator takes a ``slp_pack_t`` word whenever it holds 64 bits
or fewer, so ``pack_ready_o`` depends only on registers. The ``count`` first
bits of ``data`` are used and the rest are ignored. A word with ``align`` or
``last`` is followed by zero bits up to the byte boundary, and ``last`` ends
the job's input. Each cycle up to four whole bytes leave the accumulator,
pass through emulation-prevention insertion (a 0x03 goes in before any byte
of 0x00 to 0x03 that follows two 0x00 bytes, counting
``job_cfg_i.zero_prefix`` zeros before the slice) and are appended to a
beat buffer. A full beat of 16 bytes moves to the output register when it is
empty, which gives one beat every two cycles. No 0x03 is appended after the
last byte, which always holds the stop bit.

Every beat but the last carries 16 bytes. The last carries the rest, 0 to 16
bytes, with ``last`` set.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - words of 16 bits every cycle
     - accepted with no stall
   * - words of 64 bits every cycle
     - one every other cycle (32 bits per cycle)
   * - first beat after a word
     - at the earliest three cycles after the word is taken

Capacity and overflow
~~~~~~~~~~~~~~~~~~~~~

``job_cfg_i.slice_len`` is the capacity in bytes. The packer counts every
byte it produces, emulation-prevention bytes included, in
``stream_bytes_o``. When a byte would exceed the capacity, ``overflow_o``
rises and stays high until the next ``job_start_i``. The bytes within the
capacity are written, and the next beat out is the last one (empty if the
beat buffer held nothing). The engine's words are still taken and counted to
the end of the job, so ``stream_bytes_o`` ends at the exact number of bytes
needed. A slice that ends exactly at the capacity is not an overflow.

``done_o`` pulses once after the last beat has been taken and the last word
drained, two cycles after the handshake of the last beat at the earliest. After an overflow ``err_o`` carries
``ErrStreamOverflow`` in the same cycle as ``done_o``, so the error position
is the number of bytes needed.

An abort drops everything in the packer, withdraws a beat that is offered and
sends no last beat, because ``slp_job`` closes the write packet itself.
``idle_o`` is high from the cycle after the abort, and ``overflow_o`` and
``stream_bytes_o`` keep their values until the next ``job_start_i``.

The byte and capacity counters add or subtract at most six on their five low
bits, and the carry or borrow selects upper bits prepared in registers of
their own, so no 32-bit carry chain follows the drain.

Encoder checks
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``pack_width``, ``pack_only_in_job``
     - at most 64 bits a word, and words only between ``job_start_i`` and
       the word with ``last``
   * - ``pack_hold``, ``pack_stable``, ``sout_hold``, ``sout_stable``
     - handshakes hold until taken, except across an abort
   * - ``sout_full_unless_last``, ``one_final_beat``
     - every beat but the last is full, and one last beat per job
   * - ``start_when_idle``
     - ``job_start_i`` only while ``idle_o`` is high
   * - ``acc_tail_clear``, ``acc_in_range``, ``asm_in_range``
     - internal invariants

Verification
------------

``dv/unit/bits/tb_bits.sv`` runs both units, each against a behavioral model
in its own test module, 600 jobs each on fixed seeds, in Verilator
(``--binary --assert --timing``) and in the simulator.

The decoder test builds stored slices rich in 0x00 runs and 0x000003
patterns (also 0x03 bytes removed before bytes above 0x03), with every zero
prefix, a stop byte and up to five zero bytes escaped behind it. It offers
beats at random lane offsets and sizes with random gaps, takes random bit
counts up to the window, and compares every window bit, ``win_count_o``,
``win_final_o``, ``win_bitpos_o`` and ``byte_pos_o`` with the model in every
cycle. Jobs end in a trailing check (clean, with a nonzero byte in the zero
tail, or started before the stop bit, where a last bit of 0 is a stop-bit
error, with the error position checked) or in
an abort at a random point, after which the stream, like the gate, drops the
rest of the packet and the unit must be idle within two cycles. Some jobs take 24 bits in every cycle to check the
refill rate and the prefill latency, and the unit is reset in mid-job with a
job and a beat in the first cycle after the reset.

The encoder test packs random words of 0 to 64 bits (mostly sparse, so that
escapes are common) with garbage below the count and random ``align``,
under random output backpressure, and compares the bytes with the model.
Capacities cover ample room, an exact fit, one byte short, a point in
mid-slice and zero. It checks ``stream_bytes_o``, ``overflow_o``, the error
at ``done_o``, that the last beat follows an overflow within a few cycles,
aborts, a reset in mid-job, and the stall-free and burst rates above.
