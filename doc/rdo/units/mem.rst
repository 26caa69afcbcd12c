Memory unit and registers
=========================

``slp_rdo_mem`` is the AXI4 manager of ``slp_rdo``. It reads the table
header for the cost engine, reads state sets into the base, writes the base
to memory for a save and answers every setup and save command of the port.
``slp_rdo_regs`` is the APB4 register block of the interface specification.
It starts table loads, raises the interrupt, captures the first error and
keeps the counters.

The memory unit is split into three modules.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``slp_rdo_mem``
     - command sequence, read bursts, base and table beats, result queue,
       bus hang
   * - ``slp_rdo_mem_wr``
     - write buffer, copy of the base, AW and W issue, write responses of
       each save
   * - ``slp_rdo_mem_age``
     - age of every outstanding burst of one direction, for the timeout

Commands
--------

The unit takes one command at a time from the port. ``cmd_ready_o`` is high
while no command is held or being carried out, the result queue has room
and the write buffer is free (or the bus has hung). A taken command is
placed in a register together with ``table_base_i`` and is carried out from
the next cycle, so no logic behind the register shares a cycle with the
port. A command is answered at once, with no bus access and no hold, in
these cases:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Command
     - Status
   * - any command whose ``err`` is not ``RdoOk``
     - that ``err``
   * - setup with ``SrcKeep``
     - ``RdoOk``
   * - setup that reads, or save, after a bus hang
     - ``RdoErrBusTimeout``
   * - save while the base is invalid
     - ``RdoErrBase``

Such a result is queued in the cycle after the command is taken and is
offered from the cycle after that.

A setup with ``SrcInit`` or ``SrcSaved`` first waits until every earlier
save has its two write responses. It then clears ``base_valid_o`` and reads
32 beats. For ``SrcInit`` the start address is ``TABLE_BASE + 1024 + 512 *
{standard[0], init_type, slice_qp}``, with the ``table_base_i`` of the cycle
the command is taken. For ``SrcSaved`` it is ``addr``. Every R beat
is written to the base in the cycle after it arrives, 16 states of the beat
index, with bit 7 of each byte dropped. After the last beat ``base_valid_o``
is set if no beat carried an error response. Once a beat has an error, the
later beats of the command are taken but not written.

A save copies the base into the write buffer, one beat of 16 states per
cycle through ``base_rd_index_o`` and ``base_rd_i``, which takes 32 cycles
from the cycle after the command is taken.
Byte ``c`` of the buffer is ``{0, state}`` of context ``c``. The first
write burst (bytes 0 to 255) is presented once its 16 beats are in the
buffer, and the second once all 32 are. The W beats of a burst follow only
after its AW has been accepted. The buffer is free again when its last W
beat has been sent, and a second save can then be taken while the first
still waits for its write responses.

``mem_hold_o`` is high from the cycle after a command is taken until the
base is complete (setup) or copied (save). The last base beat or the last
copied beat is in the cycle before it falls.

Read bursts
-----------

Reads use ID 1 and are INCR bursts of up to 16 beats. A burst ends at 16
beats, at the end of the command's beats, or at a 4 KB boundary, so a read
of 32 beats is two or three bursts. All bursts of one command are presented
back to back without waiting for data, because every beat has its place in
the base or in the cost rows. ``axi_rready_o`` and ``axi_bready_o`` are
high in every cycle from the first edge after reset. R and B are registered
at the pins before use.

Results
-------

Results leave on ``mem_rsp_o`` in command order through a two-entry queue.
``kind`` is ``RspSetup`` or ``RspSave``, and ``tag``, ``index``, ``rate``,
``cost``, ``saturated`` and ``committed`` are 0. A save's entry is queued
when its copy ends and is offered once both of its write responses are in.
It reports ``RdoErrAxiWrite`` if either response was SLVERR or DECERR. A
setup reports ``RdoErrAxiRead`` if any beat had an error response.
``mem_rsp_pending_o`` is high from the cycle after a command is taken until
the cycle its result is taken. For every result taken with a status other
than ``RdoOk``, ``err_o`` carries that status with tag 0 in the next cycle.

Table load
----------

``tbl_load_i`` starts a load only while no command, result or load is in the
unit and the bus has not hung. Otherwise ``tbl_error_o`` pulses and nothing
else happens. The registers refuse such loads themselves, so this is a
second guard. A command offered in the cycle of an accepted load is taken
as well, and it waits in its register until the load has ended. A load
latches ``table_base_i`` and pulses ``tbl_start_o`` in the next cycle. It reads beats 16 to 40 of the
image (25 beats from ``TABLE_BASE + 256``) in bursts split as above and
passes each good beat on ``tbl_beat_o`` with its index from 16. After the
last beat, or a timeout, ``tbl_end_o`` is high for one cycle with
``tbl_ok_o`` set if every beat was good. The unit then waits, from the next
cycle, until ``tbl_busy_i`` is low, and pulses ``tbl_done_o`` for a good load
or ``tbl_error_o`` for a failed one. ``loading_o`` is high from the cycle
after the load is taken until that pulse. The cost engine must raise
``tbl_busy_i`` in the cycle after ``tbl_end_o`` if it has rows to build.

Bus timeout
-----------

Every burst has an age counter from the cycle it is presented on AR or AW
until its last R beat or its B response. A burst whose age reaches
``bus_timeout_i`` times out. The check is off while ``bus_timeout_i`` is 0,
as in the CABAC block. A burst ends with its registered R or B, so the hang
is flagged up to two cycles after ``BUS_TIMEOUT`` cycles have passed.

A timeout sets ``bus_hang_o``, which only the reset clears. The command
that owns the burst ends at once with ``RdoErrBusTimeout`` (a setup leaves
the base invalid, a table load ends with ``tbl_ok_o`` low). Every save
still waiting for a write response answers ``RdoErrBusTimeout`` as well. A
request already presented stays until it is accepted, and the W beats of
an accepted AW are still sent, because the AXI4 protocol requires both.
No new burst is presented. R beats and B responses that arrive after the
hang are taken and dropped.

Reset
-----

Every control register is reset by ``rst_ni``. In reset and in the first
cycle after it ``cmd_ready_o``, ``axi_rready_o`` and ``axi_bready_o`` are
low, and so are every valid output, ``mem_hold_o`` and
``mem_rsp_pending_o``. After reset the base is invalid, the bus has not
hung and the write buffer is free. Bursts outstanding at the reset are
abandoned, so the interconnect must be reset with the unit.

Memory unit ports
-----------------

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Function
   * - ``tbl_load_i``
     - in
     - start a table load, one-cycle pulse from the registers
   * - ``table_base_i[39:0]``, ``bus_timeout_i[31:0]``
     - in
     - ``TABLE_BASE`` and ``BUS_TIMEOUT``
   * - ``tbl_done_o``, ``tbl_error_o``
     - out
     - a load ended good, or failed or was refused (one-cycle pulses)
   * - ``loading_o``, ``base_valid_o``, ``bus_hang_o``
     - out
     - status bits
   * - ``err_o``
     - out
     - error event of a setup or save result (``slp_rdo_err_ev_t``)
   * - ``idle_o``
     - out
     - no command, load, result or burst in progress (bursts abandoned by
       a hang excluded)
   * - ``cmd_i``, ``cmd_valid_i``, ``cmd_ready_o``
     - in
     - setup and save commands of the port (``slp_rdo_cmd_t``)
   * - ``mem_hold_o``
     - out
     - the port holds later items
   * - ``mem_rsp_o``, ``mem_rsp_valid_o``, ``mem_rsp_ready_i``
     - out
     - setup and save results (``slp_rdo_rsp_t``)
   * - ``mem_rsp_pending_o``
     - out
     - a result of the unit is owed
   * - ``base_wr_o``, ``base_wr_valid_o``
     - out
     - one beat of 16 states into the base (``slp_rdo_base_beat_t``)
   * - ``base_rd_index_o[4:0]``, ``base_rd_i``
     - out, in
     - beat of the base to copy, and its 16 states in the same cycle
   * - ``tbl_start_o``, ``tbl_beat_o``, ``tbl_beat_valid_o``
     - out
     - table load start and beats (``slp_rdo_tbl_beat_t``)
   * - ``tbl_end_o``, ``tbl_ok_o``
     - out
     - end of the beats and their outcome
   * - ``tbl_busy_i``
     - in
     - the cost engine is building its rows
   * - ``axi_aw*`` to ``axi_rready_o``
     - 
     - AXI4 manager with the signals and widths of the CABAC block

Register block
--------------

The register block decodes ``paddr_i`` in the access phase and completes
every transfer in it, so it has no wait states. ``pready_o`` is low in
reset and rises at the first edge after it. An offset that is not listed in
the interface specification completes with ``pslverr_o`` high and reads 0.
``pstrb_i`` and ``pprot_i`` are ignored.

A write of 1 to ``CTRL.TABLE_LOAD`` pulses ``tbl_load_o`` in the same cycle
if ``busy_i``, ``loading_i`` and ``bus_hang_i`` are all low. Otherwise the
load is refused. A refused load and every ``tbl_error_i`` pulse are table
error events. They set ``IRQ_STATUS.TABLE_ERROR`` and are error events with
code ``RdoErrTableLoad`` and tag 0. ``IRQ_STATUS.BUS_HANG`` is set in the
cycle after ``bus_hang_i`` rises.

Up to five error events can arrive in one cycle: a failed and a refused
table load, and one on each of ``mem_err_i``, ``port_err_i`` and
``pick_err_i``. Each sets ``IRQ_STATUS.ERROR`` and each counts once in
``ERROR_COUNT``. ``FIRST_ERROR`` captures the first in the order table,
memory unit, port, pick while its valid bit is 0. A write of 1 to its valid
bit clears the capture, and an event acting in the same cycle is captured.
An interrupt cause acting in the same cycle as its W1C clear stays set.

Counters saturate at 2^32 − 1. ``CTRL.COUNT_CLEAR`` clears them all, and the
events that arrive in the cycle of the ``CTRL`` write are counted after the
clear.

The event inputs (``tbl_done_i``, ``tbl_error_i``, ``mem_err_i``,
``port_err_i``, ``pick_err_i``), the count inputs (``decision_i``,
``candidate_i``, ``bins_i``), the refused load and the ``COUNT_CLEAR`` strobe
are registered before they act, to keep input paths away from the capture
and the counter adders. Each of them acts one cycle after it arrives, so a
register read right after an event can see it one cycle later. Because the
events and ``COUNT_CLEAR`` are delayed alike, they act in the order in which
they arrived. The W1C writes of ``IRQ_STATUS`` and ``FIRST_ERROR`` act in
the cycle of the write, so an event that arrives in that cycle or in the
cycle before it stays set or is captured.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Function
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[11:0]``,
       ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``
     - in
     - APB4 requester
   * - ``pready_o``, ``prdata_o[31:0]``, ``pslverr_o``
     - out
     - APB4 completer
   * - ``table_base_o[39:0]``, ``bus_timeout_o[31:0]``
     - out
     - ``TABLE_BASE`` and ``BUS_TIMEOUT``
   * - ``tbl_load_o``
     - out
     - accepted table load, one-cycle pulse
   * - ``busy_i``, ``tables_valid_i``, ``loading_i``, ``base_valid_i``,
       ``bus_hang_i``
     - in
     - ``STATUS`` bits
   * - ``tbl_done_i``, ``tbl_error_i``
     - in
     - end of a table load
   * - ``mem_err_i``, ``port_err_i``, ``pick_err_i``
     - in
     - error events (``slp_rdo_err_ev_t``)
   * - ``decision_i``, ``candidate_i``
     - in
     - one pulse per decision or candidate result sent
   * - ``bins_i``
     - in
     - bins costed in the cycle (``slp_rdo_bins_t``)
   * - ``irq_o``
     - out
     - ``|(IRQ_STATUS & IRQ_ENABLE)``

Checks
------

Both units assert their handshakes. The memory unit also asserts that a
read burst stays in its 4 KB page, that an AW leaves only with its beats
buffered and a W beat only behind its AW, that every R beat and B response
is expected, that result entries always have room and that RREADY and
BREADY stay high.

``tb_rdo_mem`` runs the unit against a memory model with a byte store,
random latency and ready, error responses on chosen beats and bursts,
bursts that are never answered or answered late, and a slave that accepts
no address. The model stores a burst's data only with an OKAY B response.
The testbench keeps its own image of memory and of the base, and checks
every base beat written, every saved byte, the split of every read, the AW
of each half against the copy, that a setup reads only after the write
responses of every earlier save, results and error events in order, the
hold and pending outputs, table loads against the cost engine's busy time,
timeouts and the behaviour after a hang, and resets in mid-burst followed by
a command in the first cycle. ``tb_rdo_regs`` checks every register against
its own model of the map under random events, table loads under every
refusal condition, every mix of error events in one cycle, saturation from
deposited counter values, and a reset with an APB access waiting through it.
