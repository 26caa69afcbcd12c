# Slipway-CABAC

Slipway-CABAC is a CABAC residual entropy engine for H.264 and H.265 transform
blocks, written in SystemVerilog for a 333 MHz clock in the ASAP7 reference
flow. One source tree builds two variants with identical ports:
`slp_cabac_dec` reads slice data and writes coefficient records, and
`slp_cabac_enc` reads coefficient records and writes slice data. A host
programs the engine over APB4 and queues job descriptors in memory, and the
macroblock or CU parser of the surrounding codec sends its own bins and each
transform block through a syntax port, in slice order.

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

which runs `lint` (Verilator `-Wall` and slang on both builds), `elab`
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
| decoder throughput, H.264 4:2:0 macroblocks with dense coefficients, 100-cycle memory latency | none set | 1.33 (1.09 with the earlier walk) | `make build/tb/sim-dec/perf_avc_dec.res` |
| encoder throughput, same H.264 workload | none set | 1.57 (1.15 with the earlier walk) | `make build/tb/sim-enc/perf_avc_enc.res` |
| corrupted slices flagged, one random byte each | 95 % of 1,000 | 99.2 % (992) | `make corrupt` |
| worst corrupted job time against its bound (4x clean + 1,000 cycles) | at most 1.0 | 0.285 | `make corrupt` |
| job after each corrupted slice decodes exactly | every one | every one | `make corrupt` |
| RTL lines and branches covered | 90 % | 99.1 % and 98.3 % | `make coverage` |
| cover properties of the RTL and covergroup bins reached | every one, or listed with its reason | 10 of 10 properties, 789 of 789 bins | `make coverage` |
| read and write bursts in flight at most | exactly 8 | 8 and 8 in both builds | `make top` (tests `bursts_rd`, `bursts_wr`) |
| stall causes and issue cycles against the measured job cycles | equal | equal in `perf_dec` (116,298 cycles) and `perf_enc` (81,642) | `make top` (tests `perf_dec`, `perf_enc`) |
| syntax port hold of one snapshot, buffer free | none set | 36 (decoder), 39 (encoder) | `make top` (test `saved_wpp_dep`) |
| worst setup slack at the slow corner, ideal clocks, decoder and encoder | 0 ps or more | -68.2 ps and +63.3 ps | `make synth` |
| worst setup slack by the layout estimate, decoder and encoder | 0 ps or more | +23 ps and +43 ps | `make synth` |
| mutants killed or proved equivalent | 30, at most 2 waived | 29 killed, 0 proved, 1 waived (M16) | `make mutants` |

In the campaign the unflagged slices wrote only in-range coefficients, and
the error codes equal the reference model's for every slice. The flagged
slices ended with `ErrTermValue` (872), `ErrSliceUnderrun` (95) and
`ErrTrailing` (25). The regular test list runs the first 100 slices.

Synthesis, layout and sign-off figures are in `doc/implementation.rst`,
each with the target that measured it.

## Known issues

Each line is a missed target, a failing or missing check, or a weakness
found by review, with its reason.

- Timing: `make synth-dec` leaves -68.2 ps of worst setup slack at the slow
  corner with ideal clocks in the decoder (-1,362 ps in total, 54
  endpoints). The encoder meets the clock (+63.3 ps, `make synth`). The
  layout estimate meets the clock in both (+23 ps and +43 ps). The failing
  decoder paths start at the H.265 request walk's descriptor register and
  end in the context stage's row register, through the port, the bank read
  and the row lookup (`doc/implementation.rst`).
- `make mutants-equiv`: the reworked proof that mutant M16 leaves
  `slp_hevc_dec_req` unchanged at its ports has not yet run to its end on
  the current H.265 request walk, so M16 is waived (`doc/mutants.rst`).
- Layout: `make pnr` lays out and proves the builds unit by unit, and the
  H.265 encoder walk `slp_hevc_enc` also in its two halves. It fails because
  the proof of the whole `slp_hevc_enc` ends without an answer: its record
  header check compares the number of set bits of a 64-bit map with a field,
  and the equivalence check cannot decide such a count. Both halves are
  proved, but the reader logic around them is not. Every other unit routes
  clean, meets setup and hold at both corners and is proved equal to its
  RTL, and both whole builds route clean and meet timing. `slp_job` and the
  whole decoder routed with faults at the register-file macro pins on an
  earlier commit, so the router's margin there is small. Neither routed
  whole build is proved equal to the RTL. The layouts ran on the RTL of
  commits 3840839 and aa90e42. The last timing changes of the H.265 and
  H.264 request walks and the encoder's run counter came later and have not
  been laid out or proved. `doc/implementation.rst` lists every netlist, its
  commit and its answer.
- `make gate-sim` runs the smoke test and 30 random jobs of each standard on
  both synthesized netlists from unknown register values. With `SLP_GATES`
  the testbench leaves out its probes into the RTL hierarchy, so the context
  bank checks and stall counts of the RTL runs are not made on a netlist.
- The encoder's snapshot waits for the engine to code every earlier bin,
  although only their context writes matter, so it is answered up to 39
  cycles after the previous response where the decoder takes 36
  (`make build/tb/sim-enc/saved_wpp_dep.res`). The interface specification
  first stated 36 for both and now gives the encoder's figure.
- Coverage: one cover point of the test plan, two context writes naming one
  context in a cycle, is never reached, because the engine merges such a
  pair into one write. The `arith_wr` proof of `make formal` shows this for
  both engines, and `dv/coverage/known_misses.txt` lists the point with that
  reason.
- `ErrLastPos` cannot be reached from a bitstream, because the last-position
  binarization bounds the position; the check stays as a guard and has no
  test.
- No H.264 throughput is specified, so `make build/tb/sim-dec/perf_avc_dec.res`
  and `make build/tb/sim-enc/perf_avc_enc.res` check correctness only. The
  decoder walk still issues one dropped prefix group per coefficient, because
  the end of a level prefix is known two cycles after its last group and the
  sign that follows is a bypass bin. The encoder walk reads a block's record
  only after the block before it has been coded.
- After a bus time-out the lost transaction may still arrive later; the host
  must pin-reset the engine and the interconnect before trusting later jobs.
  Every stream pairs its responses with its bursts in issue order and keeps
  a timed-out burst until its response comes, so until that reset a late or
  lost response shifts the pairing of that stream. Later read data, errors
  and, for saved-set writes, the saved-set flags can then go to the wrong job
  or set kind.
- 16-bit terminate and block counts of the completion record saturate on
  very large H.264 slices.
- `stress_host_abort` fails in the decoder: a `CTRL.ABORT` that lands just
  after a block was answered `RspOk` can drop that block's header and last
  beats, while word 3 of the completion record counts the beats around
  them.
- `stress_host_abort` is listed in `dv/tests/known_failures.txt` and left
  out of `make coverage`.
