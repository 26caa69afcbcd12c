Implementation
==============

Both variants are built for the ASAP7 PDK with one clock, ``core_clk`` on
``clk_i`` at 333 MHz (3,000 ps). Setup is met at the slow corner (SS, 0.63 V,
100 C) and hold at the fast corner (FF, 0.77 V, 25 C) with the RVT cells. The
steps run from make targets, and ``tools/README.rst`` names the tool behind each
step. Every output goes below ``$(BUILD)``, and no netlist, layout or log is
kept in the repository.

Constraints
-----------

``syn/slp_cabac.sdc`` serves synthesis, layout and sign-off, for the shipped
builds and for single units. Every port but the clock has a maximum and a
minimum delay.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``core_clk`` on ``clk_i``
     - 3,000 ps
     - 333 MHz
   * - clock uncertainty, setup
     - 60 ps
     - jitter, and skew before clock tree synthesis
   * - clock uncertainty, hold
     - 20 ps
     - launch and capture share one edge, so jitter drops out, and the
       propagated tree gives the skew. The rest covers extraction error.
   * - input delay, maximum and minimum
     - 900 ps and 50 ps
     - 30 % of the cycle is left to the logic outside a port
   * - output delay, maximum and minimum
     - 900 ps and 50 ps
     - as for inputs
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
     -
   * - output load
     - 2 fF
     -
   * - false path from ``rst_ni``
     -
     - the pin reset asserts asynchronously and is released through the two
       stages of ``slp_rst_sync``, so no logic is timed against the pin itself

The false path is the only timing exception. Paths from the synchronizer
outputs to the clear pins of the registers are timed as recovery and removal
checks once the reset net is buffered in layout.

Synthesis
---------

``make synth`` synthesizes ``slp_cabac_dec`` and ``slp_cabac_enc`` from
``rtl/slp_cabac_dec.f`` and ``rtl/slp_cabac_enc.f``, and ``make synth-unit
UNIT=name`` synthesizes one unit from the file list that holds it. Synthesis
reads the slow-corner RVT libraries and the macro models (``fakeram7_256x32``,
``fakeregfile_32x46``, ``fakeregfile_128x64``), bars the
cells that the layout platform bars, and keeps every register in the polarity
of the source so that the gate-level simulation shows the stored values of the
RTL. In the decoder, ``slp_arith_pair_dec``,
``slp_arith_bypass_dec`` and ``slp_arith_ctx_dec`` stay modules in place, so
that the timing report can name paths through them. An array over 4,096 bits
that is not behind ``slp_ram_1p`` or ``slp_ram_2p`` stops the run, and so does
a flop array over 4,096 bits in ``memories.rpt``.

A second pass of ``make synth`` synthesizes each build again with every module
kept and logic optimised over the module borders, and counts cells, registers,
macros and area by the instance below the top that holds them. It writes no
netlist. Its totals differ from those of the flat netlist by up to 8 % of the
cells, because the kept borders change some choices, and logic that the
optimisation moved over a border is counted in the row of the top. Where the top only wraps one
core instance, the rows are the instances inside that core.

.. list-table::
   :header-rows: 1

   * - File in ``$(BUILD)/synth/<variant>``
     - Contents
   * - ``results.rpt``, ``wns.rpt``, ``tns.rpt``
     - cells, registers, area, worst and total negative slack with ideal
       clocks and wires by fan-out
   * - ``estimate.rpt``
     - slack by the layout estimate (wires, clock tree, port buffers) and the
       latest paths behind it
   * - ``timing.rpt``, ``endpoints.rpt``
     - the 20 worst paths in full, the 200 worst endpoints
   * - ``named_paths.rpt``
     - the named paths below
   * - ``cells.rpt``, ``area.rpt``, ``limits.rpt``
     - cell usage, area, slew, capacitance and fan-out limits
   * - ``memories.rpt``, ``macros.rpt``
     - arrays built from registers, macros and the macro check
   * - ``unit_paths.rpt``
     - the worst path into each instance below the top
   * - ``units/units.rpt``
     - cells, registers, macros and area of each instance below the top
   * - ``<top>.v``, ``ref/``, ``stages/``
     - netlist, reference for the equivalence check and its hints

The slack of ``results.rpt`` assumes ideal clocks and wires by fan-out and no
repair. The estimate of ``estimate.rpt`` is the closer forecast of the layout,
and the tables below give both.

``syn/checks.tcl`` lists the macros of each build, and ``make synth`` fails
when the netlist holds others. Each build must hold exactly one
``fakeram7_256x32``, for the neighbor line buffer in ``slp_nbr``, and one
register-file macro per column of each bus buffer over 4,096 bits in
``slp_job``. The decoder holds three ``fakeregfile_32x46`` (``RdTable``) and
two ``fakeregfile_128x64`` (``RdSlice``). The encoder holds three
``fakeregfile_32x46`` (``RdTable``), two ``fakeregfile_128x64`` (``RdRecord``)
and three ``fakeregfile_32x46`` (``WrSlice``). The context
banks of ``slp_ctx`` (two banks of 512 seven-bit states) are registers, which
the context stage reads in the same cycle.

The file also names these path groups of the decoder, reported with
``report_checks``:

.. list-table::
   :header-rows: 1

   * - Group
     - Paths
   * - ``decision_loop``
     - from ``range_q`` and ``offset_q`` of ``slp_arith_dec`` back to them
   * - ``two_bin_decision``
     - through ``slp_arith_pair_dec`` to the range, offset and result registers
   * - ``context_read``
     - from the active bank of ``slp_ctx`` to the context stage registers in
       ``slp_arith_ctx_dec``
   * - ``context_stage``
     - every path into the context stage registers
   * - ``bypass_commit``
     - through ``slp_arith_bypass_dec``

Layout
------

``make pnr`` lays out each whole build and every unit alone. Each is
synthesized, laid out by the stock OpenROAD-flow-scripts with
``pnr/config.mk`` and ``syn/slp_cabac.sdc``, timed at both corners by
``pnr/signoff.tcl`` and then proved equal to its RTL (``make pnr-build-dec``,
``make pnr-build-enc``, ``make pnr-<unit>``). The proof runs even when the
timing failed, so that every layout ends with an answer to both, and ``make
pnr-build-equiv-<variant>`` and ``make pnr-equiv-<unit>`` repeat the proof
alone on the last layout. The whole builds time the paths between units after
routing, and their proof covers the logic outside the units. The units give
the timing of each unit against the port delays of the constraints, and a
proof that stays small where a change touches only one unit.

The layouts are independent of one another. ``make -j4 pnr PNR_CORES=2``
runs four at a time with two threads each, and the builds, which take longest,
start first. The first line of each ``summary.txt`` gives the verdict and the
wall time of its target.

.. list-table::
   :header-rows: 1

   * - Units
     - Laid out
   * - ``slp_job``, ``slp_err``, ``slp_ctx``, ``slp_nbr``
     - once, for both variants
   * - ``slp_bits_dec``, ``slp_arith_dec``, ``slp_port_dec``,
       ``slp_avc_dec``, ``slp_hevc_dec``
     - decoder
   * - ``slp_bits_enc``, ``slp_arith_enc``, ``slp_port_enc``,
       ``slp_avc_enc``, ``slp_hevc_enc``
     - encoder

In a unit layout the port delays of the constraints stand for the neighbor
units, so a path between two units has 30 % of the cycle on each side. The top
modules and ``slp_core`` hold the reset synchronizers, the wiring and some
glue logic (about 400 cells in ``slp_core``). Only the whole-build layouts
and their proofs cover them.

.. list-table::
   :header-rows: 1

   * - Setting in ``pnr/config.mk``
     - Value
   * - ``PLATFORM``, ``CORNER``, ``CORNERS``
     - ``asap7``, ``WC``, ``WC BC``
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's NLDM files of the corner and ``ADDITIONAL_LIBS``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram7_256x32``, ``fakeregfile_32x46``, ``fakeregfile_128x64``
   * - ``MACRO_PLACE_HALO``
     - 4 um by 4 um
   * - ``MACRO_PIN_STRIP``, ``POST_MACRO_PLACE_TCL``
     - 0.5 um, ``pnr/macro_pins.tcl``, see below
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*`` (the fake macros have no layout)
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 45 %, 1, 2 um
   * - ``DIE_AREA``, ``CORE_AREA`` of ``slp_nbr``
     - 64 um and 60 um square, because the macro (8.4 um by 42 um) is larger
       than the die that the utilization gives
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.10
   * - ``PLACE_PINS_ARGS``
     - pins on every track, because small units have several hundred ports
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps, because extraction after routing moves early paths by a few ps

Every signal pin of the fake macros is a 24 nm square on M4 along one edge,
two or three M4 tracks apart and a few tens of nm from the wide M4 power
straps inside the macro. Where the macro placer puts a macro so that an M5 track crosses the pin
column, the router can reach a pin with a via from M5, whose M4 enclosure then
comes within spacing of a strap, or step down to M3 right at the edge, where
the vias of neighboring pins collide. Both left spacing faults and shorts
along one pin edge in some placements (of ``slp_job`` and of both whole
builds) and none in others. ``pnr/macro_pins.tcl`` runs after macro placement
and closes a strip of ``MACRO_PIN_STRIP`` along the pin edge of every macro,
from 0.1 um inside it outward, to M3, M5 and cells (a routing obstruction on
each layer and a placement blockage). Each pin then leaves on its own M4 track
and changes layer only past the strip.

A unit or build passes when every check of the table holds. Each figure is
written to ``$(BUILD)/pnr/<unit>/signoff/signoff.rpt`` (``build_dec`` and
``build_enc`` for the builds) with the worst setup and hold paths of each
corner and the named paths of ``syn/checks.tcl`` at WC beside it, and
``summary.txt`` collects them.

.. list-table::
   :header-rows: 1

   * - Check
     - Limit
   * - worst and total setup slack at WC and at BC
     - 0 ps or more
   * - worst and total hold slack at WC and at BC
     - 0 ps or more
   * - signal nets of two or more pins without a wire
     - none
   * - violations in the router's DRC report
     - none
   * - equivalence of the routed netlist with its RTL
     - proved; no answer within the budget fails

The routed netlist is compared with the reference that synthesis wrote from
the same RTL, with the synthesis stages as hints. Registers are matched by
function, not by name, because synthesis merges and removes registers of the
RTL. Both designs start with ``rst_ni`` low for four cycles, so the proof
covers the design after reset. Values before reset are left to the
gate-level simulation. The routed netlist of a whole build is given to the
same check in one piece, with its own budget (``EQUIV_BUILD_BUDGET``, one
hour), so a build passes only when its netlist is proved. No answer within the
budget is written to ``summary.txt`` with the reason that the check gives, and
the build fails.

Gate-level simulation
---------------------

``make gate-sim`` synthesizes each build and runs the top-level testbench on
its netlist with the PDK's cell models and the project's macro models, without
timing, so every register starts unknown. Each netlist runs three tests of the top-level list: ``smoke``,
and ``random`` twice with 30 jobs, once with only H.264 jobs (``+STD=avc``)
and once with only H.265 jobs (``+STD=hevc``). The decoder decodes the jobs
and the encoder encodes them, and the testbench compares every coefficient
block or byte with the reference model. The results are written to
``$(BUILD)/gate_sim/<variant>/<run>.res``.

``SLP_GATES`` is defined for these runs. It leaves out the binds of the
testbench probes and of the formal properties, which reach signals of the RTL
hierarchy that a netlist does not have. It also adds the assertion
``control_outputs_known`` to the testbench: from the first clock of the
power-on reset on, none of ``pready_o``, ``axi_arvalid_o``, ``axi_awvalid_o``,
``axi_wvalid_o``, ``axi_rready_o``, ``axi_bready_o``, ``syn_req_ready_o``,
``syn_rsp_valid_o`` and ``irq_o`` may be unknown. The testbench also checks in
every run that these outputs are 0 in reset and for two cycles after it.
Because the probes are left out, the context bank checks and the stall counts
of the RTL runs are not made on a netlist.

Results
-------

Each figure below names the commit of the RTL that it was measured on, with
the constraints and scripts described here. The RTL of commit b849c44 gave
the area figures before the bus buffers moved to the register-file macros and
the two top levels were folded into one core (``slp_core``). The RTL of commit
3840839 holds both changes and gave the area after them and the layouts of
every unit and build. The RTL of commit aa90e42 adds the restructured H.265
walks and watchdog, and gave a second layout of the units that it changed and
of the whole decoder. The gate-level simulation ran on the RTL of commit
de76d91. The encoder's synthesis figures were measured on the RTL of commit
a3ba4c0, and the decoder's with its named paths on commit ed1adc6 (``make
synth-dec``). The tables after the named paths give the setup figures of
commits 1ce3d14, efc2524, aa90e42 and a3ba4c0.

Synthesis of the builds (``make synth``, RTL of ed1adc6 for the decoder and a3ba4c0 for the encoder):

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_cabac_dec``
     - ``slp_cabac_enc``
     - Target
   * - cells
     - 188,484
     - 142,300
     -
   * - registers
     - 39,714
     - 32,601
     -
   * - cell area
     - 28,879.4 um2
     - 22,668.8 um2
     -
   * - slack by the layout estimate
     - +23 ps
     - +43 ps
     - 0 ps or more at 3,000 ps
   * - worst slack, ideal clocks (``wns.rpt``)
     - -68.2 ps
     - +63.3 ps
     - 0 ps or more
   * - total negative slack, ideal clocks (``tns.rpt``)
     - -1,361.7 ps
     - 0 ps
     - 0 ps
   * - macros
     - one ``fakeram7_256x32`` in ``u_core.u_nbr``, three
       ``fakeregfile_32x46`` and two ``fakeregfile_128x64`` in
       ``u_core.u_job``
     - one ``fakeram7_256x32`` in ``u_core.u_nbr``, six
       ``fakeregfile_32x46`` and two ``fakeregfile_128x64`` in
       ``u_core.u_job``
     - exactly those of ``syn/checks.tcl``
   * - memories in ``slp_ctx``
     - none
     - none
     - none

Area by unit
~~~~~~~~~~~~

The second pass of ``make synth`` gives the figures of each instance below
the top. The columns before the changes were measured on the RTL of commit
b849c44 and those after them on the RTL of commit 3840839. After the changes
``slp_job``, ``slp_err``, ``slp_ctx`` and ``slp_nbr`` sit in ``u_core``, and
``slp_job_rin`` (``u_rin``) is gone from the encoder. The area includes that of
the macros.

.. list-table::
   :header-rows: 1

   * - Instance
     - Decoder, before the buffer and core changes
     - Encoder, before the buffer and core changes
     - Decoder, after the buffer and core changes
     - Encoder, after the buffer and core changes
   * - ``u_job``
     - 81,507 cells, 23,540 registers, 12,907.3 um2
     - 82,400 cells, 24,314 registers, 13,206.6 um2
     - 52,261 cells, 16,292 registers, 5 macros, 10,085.3 um2
     - 45,656 cells, 12,801 registers, 8 macros, 8,579.9 um2
   * - ``u_arith``
     - 57,656 cells, 7,386 registers, 7,904.6 um2
     - 38,023 cells, 7,507 registers, 5,397.4 um2
     - 59,698 cells, 7,387 registers, 8,177.5 um2
     - 38,611 cells, 7,507 registers, 5,440.6 um2
   * - ``u_hevc``
     - 32,170 cells, 4,961 registers, 4,291.7 um2
     - 16,005 cells, 2,275 registers, 2,100.9 um2
     - 32,711 cells, 4,978 registers, 4,351.6 um2
     - 16,158 cells, 2,273 registers, 2,118.9 um2
   * - ``u_ctx``
     - 26,586 cells, 7,233 registers, 4,190.1 um2
     - 28,275 cells, 7,233 registers, 4,281.6 um2
     - 24,972 cells, 7,239 registers, 3,886.6 um2
     - 27,447 cells, 7,239 registers, 4,082.3 um2
   * - ``u_avc``
     - 3,323 cells, 882 registers, 544.6 um2
     - 2,714 cells, 529 registers, 412.3 um2
     - 3,298 cells, 889 registers, 543.6 um2
     - 2,822 cells, 591 registers, 437.0 um2
   * - ``u_bits``
     - 3,440 cells, 412 registers, 455.2 um2
     - 3,017 cells, 594 registers, 477.0 um2
     - 3,210 cells, 400 registers, 435.0 um2
     - 3,095 cells, 594 registers, 485.5 um2
   * - ``u_port``
     - 3,084 cells, 769 registers, 476.0 um2
     - 2,375 cells, 725 registers, 410.1 um2
     - 3,152 cells, 790 registers, 490.3 um2
     - 2,625 cells, 739 registers, 433.0 um2
   * - ``u_err``
     - 1,618 cells, 378 registers, 273.9 um2
     - 1,749 cells, 378 registers, 285.9 um2
     - 1,728 cells, 378 registers, 282.9 um2
     - 1,758 cells, 378 registers, 286.8 um2
   * - ``u_nbr``
     - 297 cells, 69 registers, 1 macro, 392.1 um2
     - 294 cells, 69 registers, 1 macro, 391.3 um2
     - 302 cells, 69 registers, 1 macro, 392.1 um2
     - 295 cells, 69 registers, 1 macro, 391.5 um2
   * - ``u_rin``
     - not in the decoder
     - 48 cells, 12 registers, 7.4 um2
     - not in the decoder
     - removed
   * - ``u_pin_rst``, ``u_eng_rst``
     - 7 cells, 4 registers, 1.7 um2
     - 6 cells, 4 registers, 1.6 um2
     - 6 cells, 4 registers, 1.6 um2
     - 6 cells, 4 registers, 1.6 um2
   * - logic at the top
     - 13,244 cells, 1,158.0 um2
     - 3,766 cells, 311.9 um2
     - 14,201 cells at the top and 407 in ``u_core``, 1,230.1 um2
     - 4,248 cells at the top and 363 in ``u_core``, 361.8 um2
   * - total of the pass
     - 222,932 cells, 45,634 registers, 1 macro, 32,595.2 um2
     - 178,672 cells, 43,640 registers, 1 macro, 27,283.8 um2
     - 195,946 cells, 38,426 registers, 6 macros, 29,876.8 um2
     - 143,084 cells, 32,195 registers, 9 macros, 22,619.1 um2
   * - flat netlist of ``make synth``
     - 214,245 cells, 45,695 registers, 31,128.6 um2
     - 178,544 cells, 43,639 registers, 27,332.4 um2
     - 181,781 cells, 38,448 registers, 27,730.0 um2
     - 143,084 cells, 32,186 registers, 22,619.1 um2

Named paths of the decoder (``make synth-dec``, RTL of ed1adc6), by ideal clocks:

.. list-table::
   :header-rows: 1

   * - Group
     - Worst path
     - Slack
   * - ``decision_loop``, ``two_bin_decision``
     - ``u_arith.range_q[6]`` to ``u_arith.offset_q[5]``
     - +286.5 ps
   * - ``context_read``
     - ``u_ctx.u_active.states_q[1554]`` to ``u_arith.u_ctx/a_row_q[40]``
     - +1,524.9 ps
   * - ``context_stage``
     - ``u_hevc.u_req.desc_q[290]`` to ``u_arith.u_ctx/a_row_q[40]``
     - -68.2 ps
   * - ``bypass_commit``
     - ``u_arith.used_q[4]`` to ``u_arith.u_ctx/a_row_q[40]``
     - +46.4 ps

The two-bin decision loop meets the clock. The 54 failing endpoints are bits
of the context stage's row register ``a_row_q``, and every one has its worst
path from the H.265 request walk's descriptor register ``u_hevc.u_req.desc_q``,
through the port, the bank read and the row lookup. The H.264 walk holds its
head descriptor and its queue occupancy flags in registers, and none of the
200 worst endpoints has its worst path from that walk. The bank read alone
leaves 1.5 ns.

The worst slack with ideal clocks moves by tens of picoseconds with changes
elsewhere in the design. Commit 7e85e27, with the same H.264 walk on the
earlier job unit, met the clock with +20.7 ps. Commit c5246de, with the
current job unit and the earlier walk, left -166.2 ps, with its worst paths
from the bypass bin count ``u_arith.used_q``.

Setup paths of the H.265 walks and the watchdog (``make synth``), worst slack
with ideal clocks, before (commit 1ce3d14) and after (commit efc2524):

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - After
   * - decoder, result register into the context stage
     - -259.6 ps
     - -74.7 ps
   * - decoder, walk phase register into the context stage
     - not reported apart
     - -89.7 ps
   * - decoder, walk sequence register to its descriptor register
     - -104.8 ps
     - +53.5 ps or more (worst path into ``u_hevc``)
   * - encoder, H.265 emit stage, mask register to buffer register
     - -252.2 ps
     - +152.2 ps or more (worst path into ``u_hevc``)
   * - encoder, watchdog budget sum to the budget register
     - -160.7 ps
     - +107.7 ps or more (worst path into ``u_core``, in ``u_err``)
   * - decoder build, worst slack / total negative slack
     - -259.6 ps / -24,654.8 ps
     - -89.7 ps / -2,782.6 ps
   * - decoder build, slack by the layout estimate
     - +9 ps
     - +8 ps
   * - encoder build, worst slack / total negative slack
     - -252.2 ps / -18,999.5 ps
     - -46.5 ps / -46.5 ps
   * - encoder build, slack by the layout estimate
     - +56 ps
     - +32 ps

The targets are those of the synthesis table above. The encoder emit stage builds, binarizes and
inserts its bypass strings in three stages, and the watchdog sums its budget
in three steps of adders no wider than 33 bits. The worst path into
``u_core`` of the decoder is in ``u_err`` too, with +92.7 ps.

Setup paths of the context stage and of the encoder's output stage
(``make synth``), with ideal clocks, before (commit aa90e42) and after
(commit a3ba4c0):

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - After
   * - decoder, endpoints whose worst path starts in the H.265 request walk
     - -89.7 ps, 51 failing
     - +79.9 ps, none failing
   * - decoder, endpoints whose worst path starts at the engine's result
       register
     - -74.7 ps, 39 failing
     - none among the 200 worst endpoints (down to +216.5 ps)
   * - decoder, endpoints whose worst path starts in the H.264 walk
     - not reported, behind worse paths from the H.265 walk
     - -35.9 ps, 11 failing
   * - encoder, outstanding-run counter ``u_arith.u_out.run_q``
     - -46.5 ps
     - none among the 200 worst endpoints (down to +471.7 ps)
   * - decoder build, worst slack / total negative slack
     - -89.7 ps / -2,782.6 ps
     - -35.9 ps / -230.1 ps
   * - decoder build, slack by the layout estimate
     - +8 ps
     - +17 ps
   * - encoder build, worst slack / total negative slack
     - -46.5 ps / -46.5 ps
     - +63.3 ps / 0 ps
   * - encoder build, slack by the layout estimate
     - +32 ps
     - +43 ps

The H.265 request side forms a request for each of its four candidates and
the result picks among finished requests. The encoder's run counter keeps
whole 64-bit words apart from the bits below a word.

Layout of the units (``make pnr``, RTL of 3840839). Cells are those of the
routed netlist without fill, decap and tap cells, macros included. The target
of every slack is 0 ps or more. Every unit but ``slp_job`` had every signal net
routed and no violation in the router's DRC report.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Equivalence
   * - ``slp_job``
     - layout stopped
     - not timed
     - not timed
     - not timed
     - not timed
     - not run
   * - ``slp_err``
     - 2,136
     - +234.1 ps
     - +1,165.7 ps
     - +20.5 ps
     - +17.8 ps
     - proved
   * - ``slp_ctx``
     - 35,903
     - +259.4 ps
     - +722.3 ps
     - +69.1 ps
     - +21.4 ps
     - proved
   * - ``slp_nbr``
     - 366
     - +816.3 ps
     - +990.3 ps
     - +38.1 ps
     - +22.3 ps
     - proved
   * - ``slp_bits_dec``
     - 3,293
     - +693.8 ps
     - +1,044.8 ps
     - +38.6 ps
     - +23.8 ps
     - proved
   * - ``slp_arith_dec``
     - 20,744
     - +148.1 ps
     - +657.7 ps
     - +67.8 ps
     - +20.6 ps
     - proved
   * - ``slp_port_dec``
     - 3,646
     - +511.5 ps
     - +837.2 ps
     - +26.1 ps
     - +16.8 ps
     - proved
   * - ``slp_avc_dec``
     - 3,748
     - +295.8 ps
     - +732.7 ps
     - +43.8 ps
     - +13.7 ps
     - proved
   * - ``slp_hevc_dec``
     - 26,301
     - **-6.7 ps** (total -26.9 ps)
     - +574.4 ps
     - +49.5 ps
     - +10.7 ps
     - proved
   * - ``slp_bits_enc``
     - 3,046
     - +1,045.2 ps
     - +1,579.5 ps
     - +31.5 ps
     - +18.3 ps
     - proved
   * - ``slp_arith_enc``
     - 30,788
     - +652.1 ps
     - +904.6 ps
     - +55.7 ps
     - +14.5 ps
     - proved
   * - ``slp_port_enc``
     - 3,135
     - +560.2 ps
     - +860.0 ps
     - +25.9 ps
     - +17.1 ps
     - proved
   * - ``slp_avc_enc``
     - 3,343
     - +863.2 ps
     - +1,004.6 ps
     - +23.3 ps
     - +17.1 ps
     - proved
   * - ``slp_hevc_enc``
     - 16,041
     - +68.3 ps
     - +627.7 ps
     - +49.6 ps
     - +10.9 ps
     - no answer
   * - ``slp_hevc_enc_prep``
     - 5,895
     - +333.6 ps
     - +1,048.7 ps
     - +34.2 ps
     - +15.3 ps
     - proved
   * - ``slp_hevc_enc_emit``
     - 9,012
     - +197.7 ps
     - +959.5 ps
     - +46.2 ps
     - +14.1 ps
     - proved

``slp_job`` did not finish its layout. Detailed routing left 320 violations
(174 metal spacing, 74 shorts, 65 end-of-line keep-out, 6 end-of-line spacing,
1 corner spacing) around the pins of a ``fakeregfile`` macro on M4 and M5,
and the extraction of the final report then refused the layout because of the
shorts, so the unit was neither timed nor proved. A second layout of the same
netlist with a macro halo of 6 um in place of 4 um, outside
``pnr/config.mk``, removed the shorts but still left 314 violations (105 metal
spacing, 105 end-of-line spacing, 53 corner spacing, 51 end-of-line
keep-out), so the halo was not changed.

The setup miss of ``slp_hevc_dec`` runs from ``bin_res_i[18]`` to
``bin_req_o[84]`` through 34 cells: the walk forms its next bin request from
the result of the last one in the same cycle, and at the unit's ports that
path has only the 1,200 ps that the two port delays leave. A second layout of
the unit on the RTL of commit b849c44, with the setup repair aimed 30 ps past
zero (``SETUP_SLACK_MARGIN``), came out worse (-11.4 ps), so that setting was
not kept. The routed netlist is proved equal to the RTL.

The proof of the whole ``slp_hevc_enc`` ended without an answer after its
hour (exit 2), with 105 compare points open, among them ``err_o[0]``,
``err_o[1]``, ``err_o[3]``, ``err_o[5]`` and ``err_o[8]``. These error bits
come from the unit's own reader logic, whose record header check compares the
field ``sb_count`` of the header with the number of set bits of its 64-bit
``bitmap``. On the RTL of commit b849c44 these jobs on synthesized netlists of
the unit also ended without an answer after 10 to 20 minutes, each with the
same error bits open: the unit as synthesized for layout, the unit
synthesized with every register of the source kept, the same netlist with its
registers paired one to one against a word-level reference of the source, the
unit synthesized without the rewrites that are hardest to prove, and the
reader logic alone with both halves as black boxes (2,888 cells, 109 points
open). A module of 108 cells that only compares the count of 64 bits with a
7-bit input into one register also ended without an answer after five
minutes, whether the count was written as a chain of 64 additions or as a tree
of four-bit sums. The halves hold none of this logic and are proved.

The units that the RTL of commit aa90e42 changed were laid out and proved
again on it (``make pnr-<unit>``), with every signal net routed and no
violation in the router's DRC report:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Equivalence
   * - ``slp_job``
     - 62,855
     - +283.2 ps
     - +727.1 ps
     - +49.1 ps
     - +10.7 ps
     - proved
   * - ``slp_err``
     - 2,470
     - +316.5 ps
     - +1,199.4 ps
     - +22.9 ps
     - +11.8 ps
     - proved
   * - ``slp_port_dec``
     - 3,690
     - +526.6 ps
     - +844.7 ps
     - +24.9 ps
     - +15.1 ps
     - proved
   * - ``slp_avc_dec``
     - 3,748
     - +295.8 ps
     - +732.7 ps
     - +43.8 ps
     - +13.7 ps
     - proved
   * - ``slp_hevc_dec``
     - 33,463
     - +64.1 ps
     - +625.3 ps
     - +48.2 ps
     - +13.8 ps
     - proved
   * - ``slp_port_enc``
     - 3,190
     - +560.9 ps
     - +856.6 ps
     - +16.5 ps
     - +13.7 ps
     - proved
   * - ``slp_avc_enc``
     - 3,343
     - +863.2 ps
     - +1,004.6 ps
     - +23.3 ps
     - +17.1 ps
     - proved
   * - ``slp_hevc_enc_prep``
     - 5,762
     - +770.8 ps
     - +1,040.3 ps
     - +36.0 ps
     - +15.8 ps
     - proved
   * - ``slp_hevc_enc_emit``
     - 7,888
     - +671.4 ps
     - +1,000.2 ps
     - +34.3 ps
     - +14.2 ps
     - proved

On this RTL ``slp_hevc_dec`` meets setup at WC by 64.1 ps, and ``slp_job``
routes without a DRC violation, meets setup and hold and is proved, where its
layout on the RTL of 3840839 did not finish. The placement of the
register-file macros and the cells around their pins decides whether the
router closes, so the margin at those pins is small. The whole ``slp_hevc_enc`` was not laid
out again on this RTL.

The whole decoder was laid out again on the RTL of aa90e42 (``make
pnr-build-dec``). It routed every signal net with no violation in the
router's DRC report and met the clock at both corners:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_cabac_dec``
     - Target
   * - cells without fill, decap and tap cells
     - 212,051
     -
   * - setup slack WC, worst and total
     - +306.3 ps, 0 ps
     - 0 ps or more
   * - setup slack BC
     - +791.4 ps
     - 0 ps or more
   * - hold slack WC
     - +46.2 ps
     - 0 ps or more
   * - hold slack BC, worst and total
     - +9.9 ps, 0 ps
     - 0 ps or more

Its worst setup path at WC runs from the engine reset synchronizer
(``u_core.u_eng_rst.sync_q[1]``) to ``u_hevc.u_res.state_q[225]``.

Layout of the whole builds (``make pnr``, RTL of 3840839):

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_cabac_dec``
     - ``slp_cabac_enc``
     - Target
   * - cells without fill, decap and tap cells
     - layout stopped
     - 160,697
     -
   * - setup slack WC, worst and total
     - not timed
     - +297.7 ps, 0 ps
     - 0 ps or more
   * - setup slack BC
     - not timed
     - +752.8 ps
     - 0 ps or more
   * - hold slack WC
     - not timed
     - +43.4 ps
     - 0 ps or more
   * - hold slack BC, worst and total
     - not timed
     - +10.0 ps, 0 ps
     - 0 ps or more
   * - unrouted signal nets
     - none
     - none
     - none
   * - violations in the router's DRC report
     - **240**
     - none
     - none

The router left 240 violations in the whole decoder (107 metal spacing, 55
end-of-line spacing, 30 corner spacing, 25 end-of-line keep-out, 22 cut
spacing, 1 short), nearly all on M4 and V3 beside the pin edge of the
``fakeregfile_128x64`` placed at the left edge of the core, and the final
extraction refused the layout because of the short. The decoder was therefore
not timed after routing. The encoder, with eight register-file macros, routed
clean and met setup and hold at both corners. Its worst setup path at WC runs
from the engine reset synchronizer (``u_core.u_eng_rst.sync_q[1]``) to
``u_core.u_err.elapsed_q[33]``.

Gate-level simulation (``make gate-sim``, RTL of de76d91) passed every run
on the netlists of both builds, started from unknown register values. The
``control_outputs_known`` assertion held in every run. Its failure was
checked once by hand on a copy of the decoder netlist of commit b849c44 in
which the register behind ``pready_o`` had lost its reset and held its own
value, and the run then failed on the first clock of the reset.

.. list-table::
   :header-rows: 1

   * - Build
     - Run
     - Jobs checked against the model
     - Result
   * - ``slp_cabac_dec``
     - ``smoke``
     - 2
     - pass
   * - ``slp_cabac_dec``
     - ``random_avc``
     - 30
     - pass
   * - ``slp_cabac_dec``
     - ``random_hevc``
     - 30
     - pass
   * - ``slp_cabac_enc``
     - ``smoke``
     - 2
     - pass
   * - ``slp_cabac_enc``
     - ``random_avc``
     - 30
     - pass
   * - ``slp_cabac_enc``
     - ``random_hevc``
     - 30
     - pass

Not run or not passed
---------------------

* ``slp_job`` and the whole decoder did not finish their layouts on the RTL
  of 3840839 (``make pnr``). The router left spacing faults and shorts at
  the M4 pins of the ``fakeregfile`` macros, and the final extraction refused
  the layout. On the RTL of aa90e42 both route clean and meet the clock, and
  ``slp_job`` is proved, so the margin of the router at those pins is small.
* ``slp_hevc_dec`` missed setup at WC in its unit layout by 6.7 ps (total
  -26.9 ps) on the RTL of 3840839, from ``bin_res_i[18]`` to
  ``bin_req_o[84]``. On the RTL of aa90e42 it meets setup by 64.1 ps and is
  proved.
* The proof of the whole ``slp_hevc_enc`` ends without an answer, so
  ``make pnr`` fails on it. Both halves are proved, but the reader logic of
  ``slp_hevc_enc`` outside them is not.
* The whole encoder and the whole ``slp_hevc_enc`` were not laid out again
  on the RTL of aa90e42, and the units that it left unchanged keep their
  figures of 3840839.
* The proof of the routed whole encoder ended without an answer after its
  hour on the RTL of 0b60126 (``make pnr-build-enc``), so that build fails and
  the glue of the top modules and ``slp_core`` is not proved.
* The ideal-clock slack of synthesis is negative in the decoder: -68.2 ps
  (total -1,361.7 ps, ``make synth-dec``, RTL of ed1adc6) from the H.265
  request walk's descriptor register (``u_hevc.u_req.desc_q[290]``) into the
  context stage (``u_arith.u_ctx/a_row_q[40]``). The encoder meets the clock
  (+63.3 ps), and the layout estimate meets it in both builds.
* With a hold uncertainty of 60 ps, hold repair reached its buffer limit in
  ``slp_ctx``, ``slp_arith_dec``, ``slp_avc_dec`` and ``slp_port_dec`` and hold
  failed at BC by up to 17.2 ps. The hold uncertainty is 20 ps since, for the
  reason given under Constraints.
* The netlists run only ``smoke`` and the two ``random`` mixes, and without the
  probes of the testbench (``SLP_GATES``).
* DRC and LVS of the GDS by KLayout were not run. The DRC figure is that of the
  router.
