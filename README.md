# Slipway-CABAC

Slipway-CABAC holds entropy coding blocks for H.264 and H.265, written in
SystemVerilog for a 333 MHz clock in the ASAP7 reference flow. Each block is
usable alone:

- `slp_cabac_dec` and `slp_cabac_enc`, the CABAC residual engine (release
  1.0), described first below;
- `slp_rdo`, a rate-distortion cost engine that estimates the bit cost of an
  encoder's candidate codings from live context states (see
  [slp_rdo](#slp_rdo)).

## CABAC engine

The CABAC engine codes H.264 and H.265 transform blocks. One source tree
builds two variants with identical ports:
`slp_cabac_dec` reads slice data and writes coefficient records, and
`slp_cabac_enc` reads coefficient records and writes slice data. A host
programs the engine over APB4 and queues job descriptors in memory, and the
macroblock or CU parser of the surrounding codec sends its own bins and each
transform block through a syntax port, in slice order.

Release 1.0 is commit 646484a. Since then the H.264 and H.265 encoder walks
have gained modes that `slp_rdo` uses (parameters `NbrFromUnit`,
`DrainOnHalt` and `BlockGroups`, and an output `checked_o`), all off or left
open in the CABAC builds, the whole builds are laid out with their units
kept as modules, and six faults found at the ports and in the constraints
are repaired: a slice-byte W beat sent before its data, errors of a later
request cutting earlier ones, a decoder block answered before its records
passed the capacity check, error positions one byte short, the per-block
watchdog budget arriving late, and an output hold budget that could not
fail. The figures below name the commit they were measured on.

```
        APB4 (host)                                  AXI4 128-bit manager
            |                                                 |
   +--------+------------------------ slp_job ----------------+--------+
   | registers, descriptor ring, table load, read and write streams,   |
   | completion ring, interrupt, soft reset with bus drain             |
   +---+-------------------+------------------+---------------+-------+
       | records (enc in)  | slice bytes      | init states   | records or
   +---v-------+      +----v-----+       +----v-----+         | bytes out
   | slp_avc   |      | slp_bits |       | slp_ctx  |         |
   | slp_hevc  |      +----+-----+       +----+-----+         |
   +--+----+---+           | bits             | states        |
      |    | bin requests  |                  |               |
      |  +-v---------------v------------------v-+             |
      |  |      slp_port   ->   slp_arith        |<--- syntax port
      |  +-----------------------------------------+   (bins, units,
   +--v------+   slp_err: first error, watchdog, abort       residual blocks)
   | slp_nbr |
   +---------+
```

Both variants instantiate `slp_core`, which holds the reset synchronizers,
`slp_job`, `slp_err`, `slp_ctx` and `slp_nbr` and merges the idle, wait and
statistics outputs of the other units. Only the engine, the syntax port, the
bit stream unit and the two walks differ between them.

### Features

- H.264 residual_block_cabac for categories 0 to 4 (4:2:0, frame and field),
  coded_block_flag contexts from neighbors through a 512-macroblock line
  buffer in one single-port macro.
- H.265 residual_coding for 4x4 to 32x32 blocks, every component, all three
  scans, sign data hiding, remaining levels with the Rice parameter and
  escape, for 8-bit and 10-bit video.
- Decoder engine with two regular bins, four bypass bins or one terminate bin
  per cycle; encoder engine with two regular or four bypass bins per cycle
  and a bounded outstanding-bit counter.
- A syntax port that carries every bin of the slice, I_PCM raw bits with
  re-initialization, and parser aborts.
- Saved context sets in memory: the wavefront and dependent-slice storage of
  each job is written to addresses its descriptor gives, and any later job
  may start from a saved set, so wavefronts, dependent slice segments ending
  inside rows and jobs of many interleaved streams share one ring.
- Bus buffers over 4,096 bits in the ASAP7 register-file macros behind a
  two-port RAM wrapper, sized for eight bursts in flight at 100 cycles of
  memory latency.
- A descriptor ring of 16 jobs with prefetch, a completion ring, table images
  loaded by firmware (no table values in the RTL), and error containment per
  job: every decoder error of the statement of work is flagged and the next
  job decodes exactly.
- A watchdog that counts only the cycles in which a residual block is walked,
  completion counts that saturate at 65,535, and a check of the
  rbsp_stop_one_bit at the end of every slice.
- Both builds laid out whole in ASAP7 at 333 MHz with their units kept as
  modules, every unit laid out and proved equal to its RTL, both routed whole
  builds proved unit by unit with their glue, and both netlists simulated
  from unknown register values.

The specification is in `doc/`: `interface.rst` (ports, registers, memory
structures, syntax port, jobs, errors), `microarchitecture.rst` (unit
contracts), `units/` (one section per unit), `model.rst` (reference model),
`verification.rst` (test plan), `design_review.rst`, `formal.rst`,
`coverage.rst` and `implementation.rst`. The C register header is
`sw/include/slp_regs.h`.

## slp_rdo

`slp_rdo` serves an encoder's mode decision. For each candidate coding of a
CU or macroblock it returns the rate R, the sum of the costs of the
candidate's bins under the context states that the CABAC encoder would hold,
and the cost J = D + λ·R. For each decision it returns the best candidate,
and a committing decision copies that candidate's states into its base set,
so the states stay live from one decision to the next. Sets are saved to
memory and restored in the layout that `slp_cabac_enc` writes, which serves
partition searches and H.265 wavefronts, and lets either block start from a
set the other saved.

```
   APB4 (host)               AXI4 128-bit manager
       |                             |
 +-----v--------+          +---------v---------+
 | slp_rdo_regs |--------->| slp_rdo_mem       |  table rows, base reads, saves
 +--------------+          +---------+---------+
                                     | base beats
                  +------------------v---------------------+
 request stream   |  slp_rdo_port --> slp_hevc_enc         |
 (setup, save, -->|    |    |         slp_avc_enc          |
  decisions,      |    |    |              | bin groups    |
  candidates,     |    |    +--------> slp_rdo_cost <------|--> slp_rdo_store
  bins, blocks)   |    | marks             | rate          |    (base and three
                  |    v                   v               |     overlays)
 result stream <--|  slp_rdo_pick: lambda * R, J, best     |
                  |  results in order, merge command       |
                  +----------------------------------------+
```

### Features

- One bin group per cycle in the CABAC encoder engine's format: one or two
  regular bins (two of one context chained through cost rows built at table
  load), up to 16 bypass bins, or a terminate bin; costs from the table
  image's cost section in 1/4096 bit, so the RTL holds no table values.
- A base set and three overlays of 512 states in flops. Each candidate
  writes only its own overlay and reads through it, forwarding stays within
  one candidate, and a committing decision merges its best overlay into the
  base in one cycle.
- λ·R in a four-part pipelined multiplier, J with saturation, strictly
  lower J wins, results in request order.
- The CABAC encoder walks instantiated from their own files; the H.264 walk
  takes its neighbor and own coded_block_flags from the unit item.
- Framing that recovers from every stray or missing item, so every begin
  gets exactly one end result; every error counted and the first captured.
- Saves and setups from saved sets or initial-state blocks, with a save and
  a later setup of one address always meeting in that order.

Its specification is in `doc/rdo/`: `interface.rst` (ports, items, results,
registers, errors, reset, concurrent events), `microarchitecture.rst`,
`units/` and `verification.rst`. The C register header is
`sw/include/slp_rdo_regs.h`.

## Building and testing

The test command is

```
make ci
```

which runs `lint` (Verilator `-Wall` and slang on the three builds, and
every RTL file against Verible's format with the settings in
`.verible-format`), `elab` (synthesis reads the three builds and refuses
latches, loops and undriven or multiply driven nets), `test` (the reference
model's self-test, every unit test, every top-level test of both CABAC
variants and of `slp_rdo` in the simulator), `formal`, `coverage` and
`mutants`. Other targets: `make corrupt` (the full corruption campaign),
`make synth`, `make pnr` and `make gate-sim`, each of which covers
`slp_rdo` as well (`syn/rdo.mk`). Which tool runs each step, with versions,
is in `tools/README.rst`.

## Measured results

### CABAC engine

The test and coverage rows were measured by a run of `.ci/run` on commit
bea92e1, and the mutant row by `make mutants` on 075f1d6, which holds the same
RTL and tests. The corruption campaign and the
gate-level rows were measured on the RTL of 5f43375, which bea92e1 holds
unchanged, with the constraints of d8648da. The synthesis, layout and proof
rows were measured by one run of `make synth` and one of `make pnr` from a
clean checkout of 11f200b, which holds the same RTL and constraints
(`doc/implementation.rst`).

| Figure | Target | Measured | Target name |
| --- | --- | --- | --- |
| decoder throughput, H.265 16x16 and 32x32 jobs, QP 22, 100-cycle memory latency | 1.4 bins per cycle | 1.617 | `make top` (test `perf_dec`) |
| encoder throughput, same workload | 1.8 bins per cycle | 2.301 | `make top` (test `perf_enc`) |
| decoder throughput, H.264 4:2:0 macroblocks with dense coefficients, 100-cycle memory latency | none set | 1.324 | `make build/tb/sim-dec/perf_avc_dec.res` |
| encoder throughput, same H.264 workload | none set | 1.569 | `make build/tb/sim-enc/perf_avc_enc.res` |
| corrupted slices flagged, one random byte each | 95 % of 1,000 | 99.2 % (992) | `make corrupt` |
| worst corrupted job time against its bound (4x clean + 1,000 cycles) | at most 1.0 | 0.280 | `make corrupt` |
| job after each corrupted slice decodes exactly | every one | every one | `make corrupt` |
| RTL lines and branches covered, CABAC units | 90 % | 99.2 % and 98.4 % | `make coverage` |
| cover properties of the RTL and covergroup bins reached, both blocks | every one, or listed with its reason | 19 of 19 properties, 880 of 880 bins | `make coverage` |
| read and write bursts in flight at most | exactly 8 | 8 and 8 in both builds | `make top` (tests `bursts_rd`, `bursts_wr`) |
| stall causes and issue cycles against the measured job cycles | equal | equal in `perf_dec` (116,330 cycles) and `perf_enc` (81,642) | `make top` (tests `perf_dec`, `perf_enc`) |
| syntax port hold of one snapshot, buffer free, sent right behind a residual request, from the later of the cycle after its acceptance and the response before it | none set | 35 (decoder), 39 (encoder) | `make top` (test `saved_wpp_dep`) |
| worst setup slack at WC of the routed whole build, decoder and encoder | 0 ps or more at 3,000 ps | +474.6 ps and +364.3 ps | `make pnr` (`pnr-build-dec`, `pnr-build-enc`) |
| worst hold slack at BC of the routed whole build, decoder and encoder, every output held 50 ps past the edge | 0 ps or more | +11.3 ps and +11.4 ps | `make pnr` |
| unrouted nets and router DRC violations, both builds and all 14 units | none | none | `make pnr` |
| units whose routed netlist is proved equal to the RTL | all 14 | all 14 | `make pnr` |
| routed whole builds proved equal to the RTL, unit by unit with the glue | both | both, 19 of 19 proofs each | `make pnr` (`pnr-build-equiv-dec`, `pnr-build-equiv-enc`) |
| netlist runs from unknown register values (smoke, 30 H.264 and 30 H.265 jobs) | pass | pass on both builds | `make gate-sim` |
| worst setup slack with ideal clocks at the slow corner, decoder and encoder (forecast) | none; the routed build is the measure | -110.1 ps and -19.1 ps | `make synth` |
| mutants killed or proved equivalent | 30, at most 2 waived | 29 killed, 0 proved, 1 waived (M16) | `make mutants` |
| RTL files in Verible's format | every one | every one | `make lint` (`lint-format`) |

In the campaign the unflagged slices wrote only in-range coefficients, and
the error codes equal the reference model's for every slice. The flagged
slices ended with `ErrTermValue` (872), `ErrSliceUnderrun` (95) and
`ErrTrailing` (25). The regular test list runs the first 100 slices.

### slp_rdo

The test, coverage and proof rows were measured by the same run of
`.ci/run` on bea92e1, and the mutant row by `make mutants` on 075f1d6, which
holds the same RTL and tests and the renewed record of the M60 proof.
The gate-level runs were measured on 779cf20, whose RTL of the block later
commits hold unchanged. Synthesis and every layout and proof were measured
by the same runs of `make synth` and `make pnr` on 11f200b as the CABAC
engine's.

| Figure | Target | Measured | Target name |
| --- | --- | --- | --- |
| top-level tests, each result and base checked against the cost model | pass | 33 of 33 and the model check | `make test` (`rdo-ci`) |
| throughput, 64 H.265 16x16 and 32x32 QP 22 candidates, 100-cycle memory latency | none set | 2.304 bins per cycle | `make test` (test `rdo_perf`) |
| cycles without a group over that run, by cause | none set | 139 request, 11 walk, 88 merge, 0 overlay, 0 command, 0 pick, of 27,430 | `make test` (test `rdo_perf`) |
| RTL lines and branches covered, `rtl/rdo` | 90 % | 97.1 % and 99.7 % | `make coverage` |
| test plan cover points | every one, or listed with its reason | 91 of 91 bins | `make coverage` |
| formal properties: overlay roles, writes only to the group's overlay, merges, reads, one end result per begin in order | proved | all pass, bounded at 22, 18 and 12 steps | `make formal` (`rdo/*`) |
| mutants killed or proved equivalent | 30, at most 2 waived | 29 killed, 1 proved (M60), 0 waived | `make mutants` |
| worst setup slack with ideal clocks at the slow corner | 0 ps or more at 3,000 ps | +44.0 ps (172,540 cells) | `make synth` (`synth-rdo`) |
| whole-block layout, units kept as modules: unrouted nets, router DRC violations | none | none | `make pnr` (`pnr-build-rdo`) |
| worst setup slack at WC and hold slack at BC of the routed whole block | 0 ps or more | +177.0 ps and +8.8 ps | `make pnr` (`pnr-build-rdo`) |
| routed whole block proved equal to the RTL, unit by unit with the glue | pass | 17 of 17 proofs | `make pnr` (`pnr-build-equiv-rdo`) |
| unit layouts (6 units and both walks in the block's settings): unrouted nets, router DRC violations | none | none | `make pnr` (`pnr-rdo`) |
| worst setup slack at WC and hold slack at BC over the unit layouts | 0 ps or more | +416.3 ps (`slp_rdo_store`) and +9.5 ps (`slp_rdo_pick`) | `make pnr` (`pnr-rdo`) |
| unit layouts proved equal to the RTL | all 8 | all 8 | `make pnr` (`pnr-rdo`) |
| netlist runs from unknown register values (`rdo_smoke`, `rdo_random`), control outputs known after reset | pass | pass | `make gate-sim` (`gate-sim-rdo`) |

The block is laid out whole with its units kept as modules, as the CABAC
builds are, and also unit by unit, from the CABAC block's config and
constraints. Synthesis, layout, proof and
gate-level figures of both blocks are in `doc/implementation.rst`.

## Known issues

Each line is a check that is unmet or waived, or a weakness found by review,
with its reason. None of them corrupts data or hangs a block in the use that
its interface specification allows.

### CABAC engine

- The whole-build layouts rely on `pnr/module_pins.tcl` to keep unit pins
  as synthesis wired them. Without it the router's repair left unit inputs
  that their unit never reads without a driver, and took out or inverted
  the driver of unit outputs that no other unit reads, so that the proofs
  refused or failed the routed netlist (`tools/README.rst`). The hook puts
  such inputs back on their noted driver and keeps such outputs untouched,
  and the proofs check the result.
- `slp_job` enters each CABAC build as the netlist of its own synthesis,
  synthesized against the port delays of the constraints rather than with
  the other units around it, because the module that the build's synthesis
  gives it had no proof against its RTL after 35 minutes in the decoder. The
  whole-build layouts time its paths to the other units.
- The glue proofs of all three whole builds run with the checker's rule on clock
  and reset pins turned off. The only ASAP7 register with a clear pin stores
  the complement of its data, so the last stage of a reset synchronizer can
  never have the partner of one polarity that the rule asks for; this, and
  no merged register, is what stopped the flat proof of release 1.0
  (`doc/implementation.rst`, `tools/README.rst`). The unit proofs keep the
  rule.
- Mutant M16 (the reset value of a flag of the H.265 request walk that every
  block clears before it reads it) can be neither killed nor proved: its proof
  ran 130 minutes without an answer, so it stays waived with its reason
  (`doc/mutants.rst`, `make mutants-equiv`).
- 173 paths run combinationally from an input port of a unit to one of its
  output ports, among them chains across several units in one cycle, such as
  the engine's result through a walk's next request and the context read
  back into the engine. They are the single-cycle returns the two-bin
  schedule is built on, and the whole-build layouts time them
  (`doc/design_review.rst`, row RR11).
- The encoder's snapshot waits for the engine to code every earlier bin,
  although only their context writes matter, so it is answered up to 39
  cycles after the previous response where the decoder takes 35
  (`make build/tb/sim-enc/saved_wpp_dep.res`), and up to 40 behind a
  `SynRaw`. A decoder snapshot sent right behind the begin waits for the
  initial offset check and is answered 39 or 40 cycles after the begin's
  response (`doc/interface.rst`, Saved context sets). No test measures these
  two cases.
- Coverage: one cover point of the test plan, two context writes naming one
  context in a cycle, is never reached, because the engine merges such a
  pair into one write. The `arith_wr` proof of `make formal` shows this for
  both engines, and `dv/coverage/known_misses.txt` lists the point.
- `ErrLastPos` cannot be reached from a bitstream, because the last-position
  binarization bounds the position; the check stays as a guard and has no
  test.
- No H.264 throughput is specified. The decoder walk still issues one dropped
  prefix group per coefficient, because the end of a level prefix is known
  two cycles after its last group, and the encoder walk reads a block's
  record only after the block before it has been coded.
- After a bus time-out the host must pin-reset the engine and the
  interconnect before it trusts later jobs, as the interface specification
  requires. Every stream pairs its responses with its bursts in issue order
  and keeps a timed-out burst until its response comes, so until that reset a
  late or lost response can charge read data, errors or saved-set flags to a
  later job.
- In a decoder job that ends with an error, the sub-block beats of a block
  not answered `RspOk` (the one still open, or the one whose records overflow
  the capacity) can be written without its header, and completion word 3
  counts the header's slot. The records of every block answered `RspOk` are
  complete, unless a record write gets an error response, which can arrive
  after its block was answered.
- When a bus time-out ends a decoder job, word 6 leaves out the block in
  progress, which a host abort or a read error at the same moment counts, so
  it can name a block answered `RspOk` as the failing one. The test
  `abort_after_done_timeout` shows it and is listed in
  `dv/tests/known_failures.txt`.
- The decoder walks pulse a block's done one cycle after its last result,
  and an error of a later bin reaches the port no earlier than that cycle.
  The review of this rule asked for two assertions that are not written: one
  in the engine that no bin's error comes before the cycle of its result,
  and one in the core that no done falls in a cycle of an abort raised by a
  later block. The tests `walk_done_cut`, `walk_done_sweep` and
  `abort_after_done` check the outcome at the ports.
- The reference model answers the begin of a job whose initial offset is
  510 or 511 `RspAborted`, where the interface specification answers it
  `RspOk`, and does the same with a `SynRaw` whose re-initialization finds
  510 or 511, which the specification answers `RspOk` with its bits. It
  also gives an encoder overflow's
  position as the capacity rather than the capacity plus one. The tests
  that meet these cases expect the specification's values.
- `make gate-sim` leaves out the testbench's probes into the RTL hierarchy,
  so the context bank checks and stall counts of the RTL runs are not made on
  a netlist.

### slp_rdo

- A path runs combinationally from `req_i` to `prdata_o` (an item taken
  changes `STATUS.BUSY` in the same cycle). It meets timing in the block's
  synthesis (+313.4 ps with ideal clocks), and the whole-block layout times
  it in one piece with every other path (worst setup slack +177.0 ps).
- The formal proofs are bounded (22 steps for the overlay roles, 18 for the
  reads, 12 for the port's framing, which covers streams of about ten
  items), and the reads proof uses two contexts.
- A residual block whose records are both cut short and hold an empty
  listed sub-block answers `RdoErrRecordEmpty`, as the interface
  specification requires, but the reference model judges a block's
  coefficients only once its records are complete and expects
  `RdoErrRecordOrder`. No test sends that case.
- The bin counters are exact only for streams in which no candidate fails;
  a failed candidate adds between none and all of its bins, as the interface
  specification allows.
- An H.264 candidate that begins with a residual block waits for the walk
  to finish the candidate before it, because that walk takes one block at a
  time. H.265 candidates run back to back.
- The cost engine's input ready drops only in the first cycle after reset,
  because three overlays bound the rates owed, so its backpressure path is
  barely exercised by the tests.
