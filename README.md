# Slipway-CABAC

Slipway-CABAC is a CABAC residual entropy engine for H.264 and H.265 transform
blocks, written in SystemVerilog for a 333 MHz clock in the ASAP7 reference
flow. One source tree builds two variants with identical ports:
`slp_cabac_dec` reads slice data and writes coefficient records, and
`slp_cabac_enc` reads coefficient records and writes slice data. A host
programs the engine over APB4 and queues job descriptors in memory, and the
macroblock or CU parser of the surrounding codec sends its own bins and each
transform block through a syntax port, in slice order.

Release 1.0 is commit 646484a. Every figure below was measured on it; later
commits change documents and reporting scripts only.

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

## Features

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
- Both builds laid out whole in ASAP7 at 333 MHz, every unit laid out and
  proved equal to its RTL, and both netlists simulated from unknown register
  values.

The specification is in `doc/`: `interface.rst` (ports, registers, memory
structures, syntax port, jobs, errors), `microarchitecture.rst` (unit
contracts), `units/` (one section per unit), `model.rst` (reference model),
`verification.rst` (test plan), `design_review.rst`, `formal.rst`,
`coverage.rst` and `implementation.rst`. The C register header is
`sw/include/slp_regs.h`.

## Building and testing

The test command is

```
make ci
```

which runs `lint` (Verilator `-Wall` and slang on both builds, and every
RTL file against Verible's format with the settings in `.verible-format`), `elab`
(synthesis reads both builds and refuses latches, loops and undriven or
multiply driven nets), `test` (the reference model's self-test, every unit
test and every top-level test of both variants in the simulator), `formal`,
`coverage` and `mutants`. Other targets: `make corrupt`
(the full corruption campaign), `make synth`, `make pnr` and `make gate-sim`.
Which tool runs each step, with versions, is in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Target name |
| --- | --- | --- | --- |
| decoder throughput, H.265 16x16 and 32x32 jobs, QP 22, 100-cycle memory latency | 1.4 bins per cycle | 1.617 | `make top` (test `perf_dec`) |
| encoder throughput, same workload | 1.8 bins per cycle | 2.301 | `make top` (test `perf_enc`) |
| decoder throughput, H.264 4:2:0 macroblocks with dense coefficients, 100-cycle memory latency | none set | 1.328 | `make build/tb/sim-dec/perf_avc_dec.res` |
| encoder throughput, same H.264 workload | none set | 1.569 | `make build/tb/sim-enc/perf_avc_enc.res` |
| corrupted slices flagged, one random byte each | 95 % of 1,000 | 99.2 % (992) | `make corrupt` |
| worst corrupted job time against its bound (4x clean + 1,000 cycles) | at most 1.0 | 0.285 | `make corrupt` |
| job after each corrupted slice decodes exactly | every one | every one | `make corrupt` |
| RTL lines and branches covered | 90 % | 99.1 % and 98.3 % | `make coverage` |
| cover properties of the RTL and covergroup bins reached | every one, or listed with its reason | 10 of 10 properties, 789 of 789 bins | `make coverage` |
| read and write bursts in flight at most | exactly 8 | 8 and 8 in both builds | `make top` (tests `bursts_rd`, `bursts_wr`) |
| stall causes and issue cycles against the measured job cycles | equal | equal in `perf_dec` (116,298 cycles) and `perf_enc` (81,642) | `make top` (tests `perf_dec`, `perf_enc`) |
| syntax port hold of one snapshot, buffer free | none set | 36 (decoder), 39 (encoder) | `make top` (test `saved_wpp_dep`) |
| worst setup slack at WC of the routed whole build, decoder and encoder | 0 ps or more at 3,000 ps | +320.7 ps and +367.3 ps | `make pnr` (`pnr-build-dec`, `pnr-build-enc`) |
| worst hold slack at BC of the routed whole build, decoder and encoder | 0 ps or more | +9.4 ps and +7.6 ps | `make pnr` |
| unrouted nets and router DRC violations, both builds and all 14 units | none | none | `make pnr` |
| units whose routed netlist is proved equal to the RTL | all 14 | all 14 | `make pnr` |
| routed whole builds proved equal to the RTL | both | neither: no answer (see known issues) | `make pnr` (`pnr-build-equiv-dec`, `pnr-build-equiv-enc`) |
| netlist runs from unknown register values (smoke, 30 H.264 and 30 H.265 jobs) | pass | pass on both builds | `make gate-sim` |
| worst setup slack with ideal clocks at the slow corner, decoder and encoder (forecast) | none; the routed build is the measure | -120.4 ps and met | `make synth` |
| mutants killed or proved equivalent | 30, at most 2 waived | 29 killed, 0 proved, 1 waived (M16) | `make mutants` |
| RTL files in Verible's format | every one | every one | `make lint` (`lint-format`) |

In the campaign the unflagged slices wrote only in-range coefficients, and
the error codes equal the reference model's for every slice. The flagged
slices ended with `ErrTermValue` (872), `ErrSliceUnderrun` (95) and
`ErrTrailing` (25). The regular test list runs the first 100 slices.

Synthesis, layout, proof and gate-level figures are in
`doc/implementation.rst`.

## Known issues

Each line is a check that is unmet or waived, or a weakness found by review,
with its reason. None of them corrupts data or hangs the engine in the use
that the interface specification allows.

- `make pnr` fails on the proofs of the two routed whole builds
  (`pnr-build-equiv-dec`, `pnr-build-equiv-enc`), which ended without an
  answer. The decoder's ran out of its 45-minute budget. The encoder's
  stopped after 45 minutes on the engine reset synchronizer
  (`u_core.u_eng_rst.sync_q[1]`), whose register has no partner of its own
  in the reference of synthesis. Both builds route clean and meet setup and
  hold at both corners, and the routed netlist of every unit is proved, so
  what no proof covers is the glue of `slp_core` and the two tops (about 440
  cells) and the wiring between the units. On the routed encoder of an earlier
  commit, yosys-abc's `dsec` gave no answer within an hour either.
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
  cycles after the previous response where the decoder takes 36
  (`make build/tb/sim-enc/saved_wpp_dep.res`).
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
- In a decoder job that ends with an error, the sub-block beats of the block
  still open can be written without its header, and completion word 3 counts
  the header's slot. The records of every block answered `RspOk` are complete.
- `make gate-sim` leaves out the testbench's probes into the RTL hierarchy,
  so the context bank checks and stall counts of the RTL runs are not made on
  a netlist.
