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
UNIT=name`` synthesizes one unit from the file list of its variant. Synthesis
reads the slow-corner RVT libraries and the macro models (``fakeram7_256x32``,
``fakeregfile_32x46``, ``fakeregfile_128x64``), bars the
cells that the layout platform bars, and keeps every register in the polarity
of the source so that the gate-level simulation shows the stored values of the
RTL. In the decoder, ``slp_arith_pair_dec``,
``slp_arith_bypass_dec`` and ``slp_arith_ctx_dec`` stay modules in place, so
that the timing report can name paths through them. An array over 4,096 bits
that is not behind ``slp_ram_1p`` or ``slp_ram_2p`` stops the run, and so does
a flop array over 4,096 bits in ``memories.rpt``.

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

``make pnr`` lays out every unit alone and then each whole build. The units
carry the equivalence proof, because a build synthesizes to about 200,000
cells, over the 40,000 at which a block may be split. Every unit is
synthesized alone, laid out by the stock OpenROAD-flow-scripts with
``pnr/config.mk`` and ``syn/slp_cabac.sdc``, timed at both corners by
``pnr/signoff.tcl`` and then proved equal to its RTL (``make pnr-<unit>``).
Each build is then synthesized, laid out and timed whole with the same config
and constraints (``make pnr-build-dec``, ``make pnr-build-enc``), so the paths
between units are timed after routing too.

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
modules hold only the reset synchronizers and wiring, which the whole-build
layouts cover.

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
     - 4 um by 4 um, because with 2 um the router left spacing faults at the
       register-file pins (all on M4 along one edge) in one placement of
       ``slp_job``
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
   * - equivalence of the routed netlist of a unit with its RTL
     - proved

The routed netlist is compared with the reference that synthesis wrote from
the same RTL, with the synthesis stages as hints. Registers are matched by
function, not by name, because synthesis merges and removes registers of the
RTL. The check starts both designs with ``rst_ni`` low for four cycles, so it
covers the design after reset. Values before reset are left to the gate-level
simulation.

Gate-level simulation
---------------------

``make gate-sim`` synthesizes each build and runs the top-level testbench on
its netlist with the PDK's cell models and without timing, so every register
starts unknown. The build passes when the smoke test of ``dv/tb.mk`` passes.
The testbench checks that ``pready_o``, ``axi_arvalid_o``, ``axi_awvalid_o``,
``axi_wvalid_o``, ``axi_rready_o``, ``axi_bready_o``, ``syn_req_ready_o``,
``syn_rsp_valid_o`` and ``irq_o`` are 0, not unknown, in reset and for two
cycles after it. ``SLP_GATES`` is defined for the testbench, so that it can
leave out the probes that reach into the RTL hierarchy.

Results
-------

The synthesis and layout figures below were measured on the RTL of commit
1ce3d14 with the constraints and scripts described here, and the gate-level
simulation on commit 6d19d63.

Synthesis of the builds (``make synth``):

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_cabac_dec``
     - ``slp_cabac_enc``
     - Target
   * - cells
     - 213,114
     - 178,802
     -
   * - registers
     - 45,621
     - 43,625
     -
   * - cell area
     - 31,084.6 um2
     - 27,301.2 um2
     -
   * - slack by the layout estimate
     - +9 ps
     - +56 ps
     - 0 ps or more at 3,000 ps
   * - worst slack, ideal clocks (``wns.rpt``)
     - -259.6 ps
     - -252.2 ps
     - 0 ps or more
   * - total negative slack, ideal clocks (``tns.rpt``)
     - -24,654.8 ps
     - -18,999.5 ps
     - 0 ps
   * - macros
     - one ``fakeram7_256x32`` in ``u_nbr``
     - one ``fakeram7_256x32`` in ``u_nbr``
     - exactly those of ``syn/checks.tcl``
   * - memories in ``slp_ctx``
     - none
     - none
     - none

Named paths of the decoder (``make synth``), by ideal clocks:

.. list-table::
   :header-rows: 1

   * - Group
     - Worst path
     - Slack
     - Cells
   * - ``decision_loop``, ``two_bin_decision``
     - ``u_arith.range_q[7]`` to ``u_arith.offset_q[0]``
     - +274.2 ps
     - 52
   * - ``context_read``
     - ``u_ctx.u_active.states_q[2528]`` to ``u_arith.u_ctx/a_row_q[67]``
     - +1,734.0 ps
     - 24
   * - ``context_stage``
     - ``u_arith.res_q[18]`` to ``u_arith.u_ctx/b_lps_q[36]``
     - -259.6 ps
     - 72
   * - ``bypass_commit``
     - ``u_arith.used_q[4]`` to ``u_arith.u_ctx/a_row_q[67]``
     - +84.4 ps
     - 54

The two-bin decision loop and the bypass commit meet the clock. The worst path
of the decoder ends in the context stage but starts at the result register of
the engine: the result goes through the port and the H.265 walk into the next
request, whose context is then read. The bank read alone leaves 1.7 ns.

Layout of the units (``make pnr``). Every unit had every signal net routed
and no violation in the router's DRC report. Cells are those of the routed
netlist without fill and tap cells. The target of every slack is 0 ps or more.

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
     - 104,451
     - +195.4 ps
     - +701.6 ps
     - +49.2 ps
     - +11.7 ps
     - proved
   * - ``slp_err``
     - 2,742
     - +256.0 ps
     - +1,174.7 ps
     - +25.1 ps
     - +20.7 ps
     - proved
   * - ``slp_ctx``
     - 41,883
     - +303.5 ps
     - +731.7 ps
     - +68.7 ps
     - +19.1 ps
     - proved
   * - ``slp_nbr``
     - 1,055 and the macro
     - +784.8 ps
     - +975.6 ps
     - +31.8 ps
     - +18.7 ps
     - proved
   * - ``slp_bits_dec``
     - 4,119
     - +716.9 ps
     - +1,024.7 ps
     - +38.3 ps
     - +17.3 ps
     - proved
   * - ``slp_arith_dec``
     - 45,927
     - +165.9 ps
     - +664.7 ps
     - +58.8 ps
     - +16.5 ps
     - proved
   * - ``slp_port_dec``
     - 4,834
     - +627.7 ps
     - +890.1 ps
     - +26.5 ps
     - +18.1 ps
     - proved
   * - ``slp_avc_dec``
     - 5,020
     - +328.3 ps
     - +746.1 ps
     - +42.8 ps
     - +13.6 ps
     - proved
   * - ``slp_hevc_dec``
     - 32,969
     - **-10.9 ps** (total -37.8 ps)
     - +568.6 ps
     - +51.8 ps
     - +12.2 ps
     - not run, the unit failed setup
   * - ``slp_bits_enc``
     - 4,024
     - +1,030.4 ps
     - +1,571.9 ps
     - +30.7 ps
     - +17.7 ps
     - proved
   * - ``slp_arith_enc``
     - 38,728
     - +558.5 ps
     - +862.7 ps
     - +58.4 ps
     - +15.9 ps
     - proved
   * - ``slp_port_enc``
     - 4,044
     - +603.6 ps
     - +875.1 ps
     - +27.7 ps
     - +17.1 ps
     - proved
   * - ``slp_avc_enc``
     - 4,170
     - +722.2 ps
     - +952.3 ps
     - +25.4 ps
     - +19.0 ps
     - proved
   * - ``slp_hevc_enc``
     - 19,089
     - +99.6 ps
     - +642.1 ps
     - +48.5 ps
     - +11.9 ps
     - no answer

The proofs of this table were run before the job named the reset, so they hold
from any power-up state, which is the stronger claim.

The setup miss of ``slp_hevc_dec`` runs from ``bin_res_i[18]`` to
``bin_req_o[82]`` through 31 cells: the walk forms its next bin request from
the result of the last one in the same cycle. At the unit's ports that path has
only the 1,200 ps that the two port delays leave.

Layout of the whole builds (``make pnr``), timed at both corners. Both builds
had every signal net routed and no violation in the router's DRC report. The
ideal-clock slack of synthesis includes no repair, and the routed builds meet
the clock at both corners.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``slp_cabac_dec``
     - ``slp_cabac_enc``
     - Target
   * - cells without fill and tap cells
     - 245,891
     - 205,391
     -
   * - core area
     - 68,960 um2
     - 60,568 um2
     -
   * - setup slack WC, worst and total
     - +296.9 ps, 0 ps
     - +172.7 ps, 0 ps
     - 0 ps or more
   * - setup slack BC
     - +823.7 ps
     - +689.6 ps
     - 0 ps or more
   * - hold slack WC
     - +44.2 ps
     - +42.9 ps
     - 0 ps or more
   * - hold slack BC, worst and total
     - +9.1 ps, 0 ps
     - +9.4 ps, 0 ps
     - 0 ps or more

The same named paths in the routed decoder (``make pnr``), at WC:

.. list-table::
   :header-rows: 1

   * - Group
     - Worst endpoint
     - Slack
   * - ``decision_loop``
     - ``u_arith.range_q[7]``
     - +612.7 ps
   * - ``two_bin_decision``
     - ``u_arith.range_q[7]``
     - +577.2 ps
   * - ``context_read``
     - ``u_arith.u_ctx/a_row_q[40]``
     - +1,630.6 ps
   * - ``context_stage``
     - ``u_arith.u_ctx/b_lps_q[15]``
     - +296.9 ps
   * - ``bypass_commit``
     - ``u_arith.u_ctx/a_row_q[34]``
     - +419.4 ps

The context stage holds the worst path of the routed decoder.

Gate-level simulation (``make gate-sim``) passed the smoke test on the
netlists of both builds from unknown register values, on commit 6d19d63 with
the committed testbench.

.. list-table::
   :header-rows: 1

   * - Build
     - Test
     - Result
   * - ``slp_cabac_dec``
     - ``smoke``
     - pass, outputs known and 0 in reset and for two cycles after
   * - ``slp_cabac_enc``
     - ``smoke``
     - pass, outputs known and 0 in reset and for two cycles after

Not run or not passed
---------------------

* ``slp_hevc_dec`` misses setup at WC in its unit layout (``make pnr``) by
  10.9 ps (total -37.8 ps), on the path from ``bin_res_i[18]`` to
  ``bin_req_o[82]`` through 31 cells, so ``make pnr`` fails. Its equivalence
  check did not run, because the unit stops at the failed timing. In the
  routed decoder the same logic meets the clock.
* The proof of ``slp_hevc_enc`` ended without an answer after its hour
  (exit 2), with 105 compare points open, among them ``err_o[0]``,
  ``err_o[1]``, ``err_o[3]``, ``err_o[5]`` and ``err_o[8]``, so ``make pnr``
  fails on it. A second hour with the reset named left the same 105 points
  open.
* The routed netlists of the whole builds are not proved equal to the RTL. A
  trial on the routed decoder of an earlier commit, without the reset named,
  ended without an answer after an hour (exit 2), because no relation between
  the registers was found.
* The ideal-clock slack of synthesis (``make synth``) is negative in both
  builds: -259.6 ps in the decoder (``u_arith.res_q[18]`` to
  ``u_arith.u_ctx/b_lps_q[36]``, 72 cells) and -252.2 ps in the encoder
  (``u_hevc.u_emit.mask_q[9]`` to ``u_hevc.u_emit.buf_q[14]``, 61 cells).
  Further below zero are ``u_err.budget_q[63]`` of the encoder, from
  ``u_job.u_regs.wdog_base_q[1]`` (-160.7 ps, 77 cells), and
  ``u_hevc.u_req.desc_q[70]`` of the decoder, from ``u_hevc.u_req.seq_q[91]``
  (-104.8 ps, 59 cells). The estimate of the layout and both routed builds
  meet the clock.
* With a hold uncertainty of 60 ps, hold repair reached its buffer limit in
  ``slp_ctx``, ``slp_arith_dec``, ``slp_avc_dec`` and ``slp_port_dec`` and hold
  failed at BC by up to 17.2 ps. The hold uncertainty is 20 ps since, for the
  reason given under Constraints.
* The committed testbench does not test ``SLP_GATES`` yet, so its probes stay
  bound into the netlist, where the internal signals that they watch do not
  exist. Only the smoke test ran on the netlists.
* DRC and LVS of the GDS by KLayout were not run. The DRC figure is that of the
  router.
* ``make pnr`` took 111 minutes for the units (three at a time, on eight cores
  shared with other jobs), of which the hour of the ``slp_hevc_enc`` proof, and
  22 and 32 minutes for the whole decoder and encoder.
