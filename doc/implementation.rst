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
     - 900 ps and -50 ps
     - an output holds until the receiver's minimum input delay has passed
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

``make pnr`` lays out each whole build (the decoder, the encoder and
``slp_rdo``) and every unit alone. Each is synthesized, laid out by the stock
OpenROAD-flow-scripts with ``pnr/config.mk`` and ``syn/slp_cabac.sdc``, timed
at both corners by ``pnr/signoff.tcl`` and then proved equal to its RTL
(``make pnr-build-dec``, ``make pnr-build-enc``, ``make pnr-build-rdo``,
``make pnr-<unit>``). The proof runs even when the
timing failed, so that every layout ends with an answer to both, and ``make
pnr-build-equiv-<variant>`` and ``make pnr-equiv-<unit>`` repeat the proof
alone on the last layout. The whole builds time the paths between units after
routing, and their proof covers every unit in place and the logic outside the
units. The units laid out alone give the timing of each unit against the port
delays of the constraints, and a proof that stays small where a change touches
only one unit.

A whole build keeps its units as modules through synthesis and layout.
Synthesis keeps each unit of the table below with the ports of its text and
moves no logic over its borders, and the layout is linked with the hierarchy
and gives no module new ports, so buffers, ties, clock tree cells and repaired
logic stay on one side of each port. The routed netlist therefore holds one
module per unit, which is proved alone, and a top that holds ``slp_core``'s
glue, the reset synchronizers and the wiring.

Two kinds of unit pin need care in such a layout, and ``pnr/module_pins.tcl``
handles both as a hook after synthesis, after each step that repairs logic
and before the final netlist is written. A unit input that the unit never
reads has no cell behind it. When a repair rebuilds the net of such a pin
with new buffers, it moves the driver and the cells that read it to the new
net and leaves the unread pin on the old one, without a driver. In one
decoder layout the clock tree step left bit 196 of ``job_cfg`` (bit 2 of the
slice length) without a driver at ``u_avc``, ``u_bits``, ``u_hevc`` and
``u_port``, and the glue proof refused the netlist.
The hook notes the driver of every unit input after synthesis and later puts
an input that has none back on the net of its noted driver. A unit output
that no other unit reads looks dead to the repair. In the first layout of
the whole ``slp_rdo`` the floorplan took out the buffer before the
unconnected ``done_cbf_o`` of ``u_hevc`` and rebuilt the inverter before
``walk_cfg_o[295]`` of ``u_port`` so that it put out the complement, which
the proof of that unit found (not equivalent). The hook marks the net of every
such output and its driver as not to be touched, once, after synthesis, which
keeps the repair off them. Putting a pin back changes no cell and no wire,
because nothing lies behind the pin.

The layouts are independent of one another. ``make pnr`` runs
``PNR_JOBS`` of them at a time (3) with ``PNR_JOB_CORES`` threads each (3),
starts the builds first because they take longest, and goes on past a failed
layout, so that every layout ends with a verdict. It then prints the first
line of each ``summary.txt``, which gives the verdict and the wall time of
its target, and fails if any layout failed.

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
units. The maximum delays of 30 % of the cycle leave 70 % to each side of a
path between two units, so the two halves of such a path can add up to more
than one cycle, and only a layout that holds both units times it in one
piece. For hold the budgets add up: an input may change 50 ps after the edge
at the earliest, and every output is held at least that long (a minimum
output delay of -50 ps), with the clocks of both sides taken as ideal. The top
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

The routed netlist of a unit laid out alone is compared with the reference
that synthesis wrote from the same RTL, with the synthesis stages as hints.
Registers are matched by function, not by name, because synthesis merges and
removes registers of the RTL. Both designs start with ``rst_ni`` low for four
cycles, so the proof covers the design after reset. Values before reset are
left to the gate-level simulation.

The routed netlist of a whole build is proved through its hierarchy
(``make pnr-build-equiv-<variant>``). Each unit is proved in two steps: the
RTL of the unit, with the parameters that the build gives it, against the
unit's module in the synthesized netlist, and that module against the same
module of the routed netlist. The first step takes as hints the inner stages
of a synthesis of the unit alone, because those of the whole build are one
flat module, and runs again without them only if it fails within
``EQUIV_HINT_BUDGET`` (600 s). ``slp_job`` enters both CABAC builds as the
netlist of that synthesis of the unit alone, which the build's synthesis
keeps cell for cell (``BUILD_PRESYNTH_<variant>`` in ``syn/flow.mk``), so its
hints fit its module exactly. The module that the build's own synthesis gave
it was proved in 26 s with such hints in the encoder, but had no answer
after 35 minutes without hints in the decoder. The netlist of ``slp_job`` is
synthesized against the port delays of the constraints, and the whole-build
layout times its paths to the other units like any other. The top, with the
modules of the units taken out, is compared with the RTL of the top in which
the units are black boxes, so that the glue is proved and the units are
compared at their pins. The units (nine in a CABAC build, eight in
``slp_rdo``) are proved side by side. Each proof has its own budget
(``EQUIV_BUDGET`` for a unit, ``EQUIV_BUILD_BUDGET`` for the glue, one hour
each). The build passes only if all of them pass (19 in a CABAC build, 17 in
``slp_rdo``). A proof that is missing, refused or without an
answer fails it, and ``summary.txt`` gives the exit status and the verdict
line of each.

The glue proof does not look for pulses on clock and reset pins that the RTL
lacks, and the unit proofs do. The check would need a register of the same
polarity as the RTL's behind each reset synchronizer. The only register of
the ASAP7 library with a clear pin stores the complement of its data, so the
last stage of either synchronizer never has such a partner, and the check
stops at once. This, and not the chain of the two synchronizers or a register
that synthesis merges, is what ended the encoder's flat proof of release 1.0.
Synthesis keeps all four synchronizer stages as they are written. A wrapper
with one synchronizer on the pin and eight registers behind it stops in the
same way, the same netlist with that stage swapped by hand for a register
without clear and with a true output passes, and a rule that checks the reset
nets by their form refuses the engine synchronizer, because the soft reset
clears it on the clock. No change of ``slp_rst_sync`` or ``slp_core`` with the
same behaviour can give that register another polarity, so the RTL stays as
it is. The clear pins of the units' registers are driven from the units'
reset ports, and their proofs keep the check.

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

Every figure below was measured with the constraints of commit d8648da,
which have not changed since, and on the RTL of 5f43375, which later commits
hold unchanged. ``make synth`` and ``make pnr`` ran once each, with their
defaults, from a clean checkout of commit 11f200b on an eight-core machine,
side by side for the first six minutes. ``make pnr`` laid out the three
whole builds and all 22 units in that one run, in 2,125 s, and wrote about
30 GB under ``$(BUILD)/pnr``. The gate-level runs ran on
5f43375.

Synthesis of the builds (``make synth``):

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_cabac_dec``
     - ``slp_cabac_enc``
     - Target
   * - cells
     - 187,556
     - 143,070
     -
   * - registers
     - 39,844
     - 32,699
     -
   * - cell area
     - 28,999.2 um2
     - 22,738.1 um2
     -
   * - slack by the layout estimate
     - +11 ps
     - +11 ps
     - forecast only
   * - worst slack, ideal clocks (``wns.rpt``)
     - -110.1 ps
     - -19.1 ps
     - forecast only
   * - total negative slack, ideal clocks (``tns.rpt``)
     - -4,320.2 ps
     - -19.1 ps
     - forecast only
   * - macros
     - one ``fakeram7_256x32`` in ``u_core.u_nbr``, three
       ``fakeregfile_32x46`` and two ``fakeregfile_128x64`` in
       ``u_core.u_job``
     - one ``fakeram7_256x32`` in ``u_core.u_nbr``, six
       ``fakeregfile_32x46`` and two ``fakeregfile_128x64`` in
       ``u_core.u_job``
     - exactly those of ``syn/checks.tcl``

The synthesis slack is a forecast. The routed whole builds are the measure of
the 333 MHz clock. The decoder's latest path with ideal clocks runs from the
engine's count of used bits (``u_arith.used_q``) into the context stage's
row register (``u_arith.u_ctx/a_row_q``), and the encoder's from the engine's
range register (``u_arith.range_q``) into its output sequencer
(``u_arith.u_out.seq_q``), a unit whose RTL has not changed since its
synthesis met. After routing, each whole build meets setup at WC by more
than 190 ps.

Area by unit
~~~~~~~~~~~~

The second pass of ``make synth`` keeps every module and counts by instance.

.. list-table::
   :header-rows: 1

   * - Instance
     - Decoder cells
     - Decoder area
     - Encoder cells
     - Encoder area
   * - ``u_arith`` (engine)
     - 57,287
     - 8,016.2 um2
     - 38,345
     - 5,421.5 um2
   * - ``u_port`` (syntax port)
     - 3,655
     - 551.4 um2
     - 3,039
     - 466.0 um2
   * - ``u_bits``
     - 3,263
     - 439.2 um2
     - 3,070
     - 483.0 um2
   * - ``u_avc``
     - 3,256
     - 580.4 um2
     - 2,785
     - 436.0 um2
   * - ``u_hevc``
     - 28,268
     - 4,353.2 um2
     - 15,497
     - 2,102.5 um2
   * - ``u_core.u_job``
     - 58,217
     - 10,214.7 um2
     - 45,800
     - 8,593.8 um2
   * - ``u_core.u_ctx``
     - 25,258
     - 3,917.4 um2
     - 27,511
     - 4,077.8 um2
   * - ``u_core.u_err``
     - 2,445
     - 433.3 um2
     - 2,434
     - 437.3 um2
   * - ``u_core.u_nbr``
     - 301
     - 392.0 um2
     - 294
     - 391.7 um2
   * - ``u_core`` glue and reset synchronizers
     - 529
     - 39.0 um2
     - 424
     - 32.8 um2
   * - top level
     - 16,109
     - 1,440.9 um2
     - 3,871
     - 295.6 um2
   * - total
     - 198,588
     - 30,377.7 um2
     - 143,070
     - 22,738.1 um2

The top-level row holds logic that the optimisation moved over the module
borders, most of it from the decoder's engine and walks.

Layout
~~~~~~

Both CABAC builds and every unit routed every signal net with no violation
in the router's DRC report, and met setup and hold at both corners
(``make pnr``). The whole ``slp_rdo`` is under slp_rdo below.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells (synthesis)
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Equivalence
   * - ``slp_cabac_dec``
     - 202,518
     - +474.6 ps
     - +859.7 ps
     - +47.3 ps
     - +11.3 ps
     - proved
   * - ``slp_cabac_enc``
     - 147,129
     - +364.3 ps
     - +777.9 ps
     - +48.9 ps
     - +11.4 ps
     - proved
   * - ``slp_job``
     - 60,146
     - +346.9 ps
     - +756.9 ps
     - +46.0 ps
     - +11.2 ps
     - proved
   * - ``slp_err``
     - 2,470
     - +397.8 ps
     - +1,065.6 ps
     - +15.5 ps
     - +10.6 ps
     - proved
   * - ``slp_ctx``
     - 36,426
     - +257.5 ps
     - +721.0 ps
     - +69.0 ps
     - +21.3 ps
     - proved
   * - ``slp_nbr``
     - 312
     - +816.5 ps
     - +990.4 ps
     - +37.6 ps
     - +21.6 ps
     - proved
   * - ``slp_bits_dec``
     - 3,249
     - +677.8 ps
     - +1,045.5 ps
     - +31.9 ps
     - +24.6 ps
     - proved
   * - ``slp_arith_dec``
     - 39,068
     - +184.4 ps
     - +680.4 ps
     - +67.9 ps
     - +20.7 ps
     - proved
   * - ``slp_port_dec``
     - 4,050
     - +570.4 ps
     - +864.7 ps
     - +19.6 ps
     - +13.6 ps
     - proved
   * - ``slp_avc_dec``
     - 4,233
     - +273.7 ps
     - +722.3 ps
     - +35.2 ps
     - +14.4 ps
     - proved
   * - ``slp_hevc_dec``
     - 38,133
     - +67.3 ps
     - +622.4 ps
     - +51.9 ps
     - +12.0 ps
     - proved
   * - ``slp_bits_enc``
     - 3,124
     - +1,045.3 ps
     - +1,579.5 ps
     - +31.5 ps
     - +18.4 ps
     - proved
   * - ``slp_arith_enc``
     - 32,899
     - +573.4 ps
     - +883.8 ps
     - +56.0 ps
     - +14.5 ps
     - proved
   * - ``slp_port_enc``
     - 3,393
     - +511.6 ps
     - +834.7 ps
     - +18.2 ps
     - +12.9 ps
     - proved
   * - ``slp_avc_enc``
     - 3,178
     - +719.1 ps
     - +944.4 ps
     - +25.3 ps
     - +17.8 ps
     - proved
   * - ``slp_hevc_enc``
     - 15,863
     - +755.4 ps
     - +955.9 ps
     - +52.0 ps
     - +13.6 ps
     - proved

Total setup and hold slack is 0 ps at both corners in every layout. The cells
of a whole build are those of its synthesis with the units kept as modules.
After layout the decoder holds 230,714 cells and the encoder 167,390, without
fill and tap cells. Every output holds its value 50 ps past the edge (the
minimum output delay of -50 ps), so output hold paths are timed as well. The
whole ``slp_hevc_enc`` is proved in one piece, because its record reader
counts the set bits of the header's map over byte counts that it registers
first.

Each routed build is proved through its hierarchy (``make
pnr-build-equiv-<variant>``): for each of the nine units the RTL against the
unit's module in the synthesized netlist and that module against the same
module after layout, and the glue against the RTL of the top with the units
as boxes. Every one of the 19 proofs of each build passed in the target, on
a machine that ran three layouts at a time.

.. list-table::
   :header-rows: 1

   * - Proof
     - Decoder
     - Encoder
   * - RTL against the synthesized module, nine units
     - 9 proved, with hints; ``slp_job`` in 44 s, the longest
       (``slp_hevc_dec``) in 230 s
     - 9 proved, with hints; ``slp_job`` in 33 s
   * - synthesized against the routed module, nine units
     - 9 proved
     - 9 proved
   * - glue: top and ``slp_core`` with the units as boxes
     - proved
     - proved

In the decoder's layout the hook of ``pnr/module_pins.tcl`` put four unit
inputs back on their drivers after the clock tree step (bit 81 of
``job_cfg`` at ``u_avc``, ``u_bits`` and ``u_hevc``, and bit 19 of
``bin_res_i`` at ``u_port``), and in no other step or build. It kept 294
unit outputs of the decoder, 323 of the encoder and 376 of ``slp_rdo`` that no
other unit reads. The glue proofs run without the check of pulses on clock
and reset pins, for the reason given under Layout.

Three settings of the layout were needed before the routed modules could be
proved, and each showed up as a refused or failed proof of the encoder. With
the hierarchy linked but nothing else kept, the steps gave every unit new
ports, for shared inverters, ties and clock tree nets. With the module ports
kept, the floorplan still removed the logic behind unit outputs that the
build never reads, such as bits of ``tbl_beat_o`` of ``slp_job``, and left
those outputs undriven. With that logic kept as well, the flow's repair of tie
fanout moved ties into the modules of their loads and left outputs driven by
a tie undriven, and the routed ``slp_ctx`` of that run differed from its RTL
at ``snap_beat_o[0]``: a chain of inverters had been put on the net before the
inverter that drives that output, and the inverter took its input from the
first of the chain, so the output was inverted. The run with the ties left as
synthesis placed them is the one above, and its proofs found no such fault.

The flat proofs of release 1.0 ended without an answer. The decoder's ran out
of its budget, and the encoder's stopped on the control hazard of the
engine reset synchronizer explained under Layout. An earlier run of both
proofs with a one-hour budget, on the RTL of 0b60126, ended the same way, and
yosys-abc's ``dsec`` on AIGER files of that routed encoder gave no answer
within an hour.

With the strip along the macro pin edges, seven placements routed with no
DRC violation: both builds on the RTL of 0b60126 and of 646484a, and
``slp_job`` at 45 % and 40 % utilization and on 646484a. Before it, the
decoder on 0b60126 left 18 violations and the encoder 167, all at the pin
edge of one ``fakeregfile_128x64``.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate-sim`` passed every run on the netlists of both builds, started
from unknown register values, and the ``control_outputs_known`` assertion held
in every run.

.. list-table::
   :header-rows: 1

   * - Build
     - Run
     - Jobs checked against the model
     - Result
   * - ``slp_cabac_dec``
     - ``smoke``, ``random_avc``, ``random_hevc``
     - 2, 30, 30
     - pass
   * - ``slp_cabac_enc``
     - ``smoke``, ``random_avc``, ``random_hevc``
     - 2, 30, 30
     - pass

Not run or not passed
---------------------

* The glue proof of each whole build does not look for pulses on clock and
  reset pins that the RTL lacks, because no register of the ASAP7 library
  with a clear pin can meet that check (see Layout). The unit proofs make it.
* The ideal-clock slack of synthesis is negative in the decoder (-110.1 ps,
  total -4,320.2 ps) and the encoder (-19.1 ps, total -19.1 ps, ``make
  synth``). It is a forecast. The routed whole builds meet setup at WC by
  474.6 ps and 364.3 ps.
* The hold of paths between units laid out alone is timed only against the
  port budgets of each layout. The whole-build layouts time it with the units
  joined, for the CABAC builds and for ``slp_rdo``.
* The netlists run only ``smoke`` and the two ``random`` mixes, and without
  the probes of the testbench (``SLP_GATES``).
* DRC and LVS of the GDS by KLayout were not run. The DRC figure is that of the
  router.

slp_rdo
-------

``slp_rdo`` is built with the same constraints (``syn/slp_cabac.sdc``) and
layout settings (``pnr/config.mk``) as the CABAC builds, unchanged. Its
targets are in ``syn/rdo.mk``: ``make synth-rdo``, ``make pnr-build-rdo``,
``make pnr-rdo`` and ``make gate-sim-rdo``, which ``make synth``, ``make
pnr`` and ``make gate-sim`` also run. Synthesis and every layout and proof
were measured by the runs of ``make synth`` and ``make pnr`` on 11f200b given
under Results, and the gate-level runs on 779cf20, whose RTL of the block
later commits hold unchanged.

Synthesis of the block
~~~~~~~~~~~~~~~~~~~~~~

``make synth-rdo`` synthesizes the whole block from ``rtl/slp_rdo.f`` into
``$(BUILD)/synth/rdo``. The block holds no macro. The base set and the three
overlays of ``slp_rdo_store`` are registers, and so is the 512-byte write
buffer of ``slp_rdo_mem`` (4,096 bits, the most that the macro check allows
in flops).

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_rdo``
     - Target
   * - cells
     - 172,540
     -
   * - registers
     - 35,486
     -
   * - cell area
     - 25,272.9 um2
     -
   * - worst slack, ideal clocks (``wns.rpt``)
     - +44.0 ps
     - 0 ps or more
   * - total negative slack, ideal clocks (``tns.rpt``)
     - 0 ps
     - 0 ps
   * - slack by the layout estimate
     - +9 ps
     - forecast only
   * - macros
     - none
     - none

With ideal clocks the latest path runs in the request port, into its count
of owed results (``u_port.owed_q``). The worst slack into each unit is
+44.0 ps in ``u_port``, +140.9 ps in ``u_hevc``, +169.5 ps in ``u_pick``,
+464.2 ps in ``u_mem``, +597.7 ps in ``u_store``, +640.6 ps in ``u_regs``,
+659.2 ps in ``u_avc`` and +702.5 ps in ``u_cost``. By the layout estimate
the latest path runs from the port's queue output (``u_port.u_queue.out_q``)
to the store's read state (``u_store.rd_state_q``), with +66.5 ps. No unit
of the block but the H.265 walk changed since the synthesis before, which
had +146.6 ps, so the difference is mostly the optimisation's own spread.
The block also has a path from a port to a port, from ``req_i`` to
``prdata_o``. Every path into ``prdata_o`` has +364.2 ps or more with ideal
clocks.

The second pass of ``make synth-rdo`` counts cells by instance.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Area
   * - ``u_store``
     - 89,720
     - 15,889
     - 12,759.5 um2
   * - ``u_cost``
     - 36,560
     - 9,000
     - 5,327.0 um2
   * - ``u_hevc``
     - 15,277
     - 2,408
     - 2,067.4 um2
   * - ``u_mem``
     - 15,015
     - 4,387
     - 2,620.4 um2
   * - ``u_pick``
     - 6,366
     - 2,029
     - 1,119.9 um2
   * - ``u_port``
     - 3,429
     - 870
     - 550.7 um2
   * - ``u_avc``
     - 2,692
     - 546
     - 407.7 um2
   * - ``u_regs``
     - 1,242
     - 355
     - 214.8 um2
   * - ``u_rst_sync`` and top level
     - 2,239
     - 2
     - 205.4 um2
   * - total
     - 172,540
     - 35,486
     - 25,272.9 um2

Whole-block layout
~~~~~~~~~~~~~~~~~~

``make pnr-build-rdo`` lays out the whole block as the CABAC builds are laid
out: synthesis keeps the six units of the block and both walks as modules
with the ports of their text, the layout keeps their ports, and the routed
netlist is proved unit by unit and glue (17 proofs, the walks against their
RTL with the parameters that the block gives them). It routed every signal
net with no violation in the router's DRC report, met setup and hold at both
corners and passed all 17 proofs, the glue with the reset synchronizer, the
request gating, the busy flag and the result counters among them.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_rdo``
   * - cells (synthesis with the units kept)
     - 174,691
   * - cells after layout, without fill and tap cells
     - 199,565
   * - setup slack WC and BC
     - +177.0 ps and +678.3 ps
   * - hold slack WC and BC
     - +43.1 ps and +8.8 ps
   * - unrouted nets, router DRC violations
     - none, none
   * - proofs
     - 17 of 17
   * - wall time of the target
     - 1,011 s

Total setup and hold slack is 0 ps at both corners. The layout times the
paths between units after routing with the clock tree in place, the path
from ``req_i`` to ``prdata_o`` among them, and their hold with the units
joined.

Layout by unit
~~~~~~~~~~~~~~

The block is also laid out unit by unit, as the requirements allow for a
block past 40,000 cells. ``make pnr-rdo`` runs ``make pnr-<unit>`` for the
six units of ``slp_rdo`` and for
both walks with the parameters that the block gives them:
``slp_hevc_enc`` with ``DrainOnHalt`` and ``BlockGroups`` set
(``pnr-slp_hevc_enc_rdo``) and ``slp_avc_enc`` with ``NbrFromUnit`` set
(``pnr-slp_avc_enc_rdo``). The encoder build instantiates both walks with
their defaults, so its own unit layouts do not stand for these. Each unit is
synthesized alone, laid out, timed at both corners and proved equal to its
RTL as a CABAC unit is, and its results are in ``$(BUILD)/pnr/<unit>``.

Every unit routed every signal net with no violation in the router's DRC
report, met setup and hold at both corners, and was proved equal to its
RTL.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells (synthesis)
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Equivalence
   * - ``slp_rdo_store``
     - 90,277
     - +416.3 ps
     - +792.6 ps
     - +65.3 ps
     - +19.8 ps
     - proved
   * - ``slp_rdo_cost``
     - 36,914
     - +787.7 ps
     - +972.6 ps
     - +56.8 ps
     - +14.9 ps
     - proved
   * - ``slp_rdo_mem``
     - 16,742
     - +663.5 ps
     - +1,368.2 ps
     - +40.0 ps
     - +14.4 ps
     - proved
   * - ``slp_rdo_pick``
     - 7,316
     - +811.3 ps
     - +975.6 ps
     - +43.0 ps
     - +9.5 ps
     - proved
   * - ``slp_rdo_port``
     - 4,404
     - +559.0 ps
     - +864.3 ps
     - +12.2 ps
     - +10.5 ps
     - proved
   * - ``slp_rdo_regs``
     - 1,511
     - +645.3 ps
     - +901.9 ps
     - +29.2 ps
     - +22.6 ps
     - proved
   * - ``slp_hevc_enc_rdo``
     - 15,698
     - +748.7 ps
     - +948.9 ps
     - +49.2 ps
     - +11.2 ps
     - proved
   * - ``slp_avc_enc_rdo``
     - 3,064
     - +764.3 ps
     - +958.2 ps
     - +22.3 ps
     - +18.0 ps
     - proved

Total setup and hold slack is 0 ps at both corners in every layout. The
worst setup path of ``slp_rdo_store`` at WC is the base read, which returns
a beat in the cycle of its index (``base_rd_index_i`` to ``base_rd_o``).
In the run of ``make pnr``, ``slp_rdo_store`` took 490 s from synthesis to
the end of its proof, and every other unit of the block less than 150 s.
In the whole-block layout the RTL proof of ``u_store``'s module took 440 s
with hints, the longest of the 17.

On e636f37 the proof of ``slp_rdo_port`` ended after 23 minutes without an
answer (exit 2). Its reference had bits that the RTL leaves unknown, where
the port and its queue indexed tables of three candidates with a two-bit
overlay number. Commit 26987b4 gives those tables four entries, one for
every overlay number, and on it ``make pnr-slp_rdo_port`` routes clean and
is proved equal to its RTL with the settings of ``make pnr``.

Gate-level simulation of the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-sim-rdo`` synthesizes the block and runs two tests of the
top-level list on ``$(BUILD)/synth/rdo/slp_rdo.v`` with the PDK's cell
models, without timing, so every register starts unknown. Both passed, and
the assertion ``control_outputs_known`` held in both.

.. list-table::
   :header-rows: 1

   * - Run
     - Results checked against the model
     - Result
   * - ``rdo_smoke``
     - 12 (2 setups, 2 saves, 6 candidates, 2 decisions)
     - pass
   * - ``rdo_random``
     - 241 (11 setups, 2 saves, 168 candidates, 60 decisions)
     - pass

``SLP_GATES`` is defined for these runs. It adds ``control_outputs_known`` to
``tb_rdo``: from the second clock of the power-on reset on, none of
``pready_o``, ``axi_arvalid_o``, ``axi_awvalid_o``, ``axi_wvalid_o``,
``axi_rready_o``, ``axi_bready_o``, ``req_ready_o``, ``rsp_valid_o`` and
``irq_o`` may be unknown. It also leaves out the only probe of the testbench
into the RTL hierarchy, the port's stall cause that ``rdo_perf`` counts,
because a netlist does not have it.

Not run or not passed in slp_rdo
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The netlist runs only ``rdo_smoke`` and ``rdo_random``, on the netlist of
  synthesis, not on routed netlists.
* DRC and LVS of the GDS by KLayout were not run. The DRC figure is that of
  the router.
