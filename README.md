# Luneville-TRIG

Luneville-TRIG is a protocol-aware trigger engine for mixed-signal
oscilloscopes. It takes 16 logic channels at 1.024 GS/s (16 samples per
64 MHz clock), decodes serial protocols in four run-time-selectable slots,
compares decoded fields bit by bit as they arrive, runs an 8-state sequential
trigger with counters, window timers and holdoff, and emits a trigger record
with a sample-exact 48-bit timestamp a fixed 12 clocks after the word holding
the deciding sample. The target is IHP SG13G2 at 64 MHz.

```
 sample_i ─► lvt_front ──lines──► lvt_slot × NUM_SLOTS ───────────────────┐
   (glitch filter, crossbar,       (lvt_bitrec ─► lvt_dec_sync │          │ field events
    edge locator, qualifiers)                     lvt_dec_async ─► lvt_fe_reg)
              │                                                           ▼
              └──────────── qualifier events ─────────────────────► lvt_tree
                                                                          │ fire maps
 APB4 ─► lvt_regs (shadow, active, range check, commit) ──config──►  lvt_seq
                                                                          │
                                                      trigger_o, ◄── lvt_stamp
                                                      record_o
```

The specification is `doc/interface.rst`: ports, register map, pipeline,
protocol rules, comparator and sequencer semantics, and every collision
outcome. `doc/design_review.rst` keeps the review findings with their
covering tests. The software register header is `sw/lvt_regs.h`.

## Builds

| Parameter | Large | Small |
| --- | --- | --- |
| Channels | 16 | 4 |
| Samples per clock | 16 | 8 |
| Slots | 4 | 2 |
| States | 8 | 4 |
| Counters, timers | 4, 2 | 2, 1 |
| Conditions | 8 | 4 |
| Decisions per slot per word | 3 | 2 |

Each build has a wrapper (`rtl/lvt_top_large.sv`, `rtl/lvt_top_small.sv`) and
a file list (`rtl/large.f`, `rtl/small.f`).

## Features

What works, in both builds, and is checked at the top level against the
reference model:

- Sample input of 16 (4) channels by 16 (8) samples per clock with a valid,
  and a registered `sample_ready_o` that fixes sample 0 after reset.
- Per-channel glitch filter of 0 to SPC samples with one word of look-ahead,
  a crossbar with inversion for three lines per slot, and an edge locator
  across word boundaries.
- Bit recovery with a fractional NCO (8 to 2^24 samples per bit, 1/256 sample
  resolution), hard sync, SJW-clamped soft resync and the 6-sample decision
  floor, up to 3 (2) decisions per slot per clock. A UART slot restarted by a
  commit waits for a frame length of idle line before its first frame. The
  top-level tests reach 65,536 samples per bit, and the bitrec unit test runs
  frames at exactly 2^24.
- UART with 5 to 9 data bits, none, even, odd, mark or space parity, 1 or 2
  stop bits, and parity, framing and break errors.
- SPI with CPOL and CPHA, MSB or LSB first, 4 to 32-bit words, CS polarity,
  word occurrence, CS released mid-word and bit-rate errors.
- CAN 2.0A and 2.0B with destuffing, CRC-15, form, stuff and ACK errors, the
  29-bit identifier as one field, and identifier comparators for standard or
  extended frames. LIN with break detection, sync, protected identifier,
  classic and enhanced checksums. I2C with START, repeated START and STOP,
  7-bit and 10-bit addresses, ACK and NACK, and address comparators for
  either form. Each has directed top-level tests (see the test plan) and a
  random test against the model.
- Four comparators per slot (mask equal, mask not equal, in range, out of
  range), decided bit-serially at the deciding bit, and a two-level AND/OR tree
  over slots and two qualifiers for each of 8 (4) conditions. Multi-byte AND
  patterns work for SPI, CAN, LIN and I2C.
- Setup/hold qualifiers after the operating margin of the BASTION WP4
  deliverable (Measuring Operating Margin) and pulse-width qualifiers.
- An 8 (4) state sequencer with four branches per state (advance, trigger,
  restart), counter-limit and timeout branches, within and after windows,
  event counters up to 2^24, timers and holdoff up to 2^40-1 samples, event
  holdoff, single shot, and up to 4 taken branches per clock with a sticky
  overrun beyond that.
- A local controller per slot (IDLE, RESYNC, RUN, TEST) under the sequencer,
  which holds idle slots, restarts every active slot at a commit, and shows
  the running slots in `STATUS`.
- A trigger record of 48-bit timestamp, state, source and field id on
  `trigger_o`, 12 clocks after the word holding the deciding sample.
- APB4 registers with shadow and active copies, a range check that refuses
  bad commits, a flush on every commit, snapshot reads of the 48-bit
  timestamps, and an interrupt. The C header `sw/lvt_regs.h` is checked
  against the register block through APB in both builds.
- A self-test (`lvt_bist`) with two kinds of session, each started through
  APB and run for 1 to 65,536 words. A SLOT session drives every slot's lines
  from an LFSR and compacts the field-event register, which is a BILBO, as a
  MISR. A TREE session loads the field-event registers from LFSR field
  generators, whose instances mostly copy a comparator's bound with a few
  bits flipped, and drives the tree and sequencer configuration through
  test-point multiplexers with a new weighted test configuration every 512
  words. Every odd period masks the configuration words with one of eight
  constant sets aimed at long branch chains, range bounds and high counter
  bits. The sequencer runs armed, and a 96-bit record MISR takes its per-word
  result together with folds of the comparator events and levels and of the
  condition fires, sources and field ids. Observation points in `lvt_seq`
  (the loop steps, the whole first-branch table, the counter, timer and
  holdoff values and the condition maps) are folded into the same MISR input.
  The signatures are shifted into registers that software reads, and they
  equal the model's in both builds (`bist_tree` over seeds 1, 34 and all
  ones and lengths 1 to 65,536, and the other `bist_*` tests). The fault
  coverage is below its target (see Known issues).

## Measured results

Figures from the top-level tests are printed by every run of `make test`
(the `METRIC` lines and the per-test summaries in `build/tb-runs`). The
synthesis figures come from `make synth-unit`.

| Figure | Target | Measured | Target that measures it |
| --- | --- | --- | --- |
| Record latency after the deciding word, no bubble after it | 12 clocks | 12 clocks in every record of every passing top-level test, both builds | `make test` |
| Timestamp error against the model | 0 samples | 0 samples | `make test` |
| Re-arm after holdoff expiry | within 2 clocks | 0 clocks late for every re-arm (`holdoff_edge` large: 451 re-arms, 290 with the match in the expiry word) | `make test` |
| Frames missed at minimum gap with holdoff of SPC samples | none | none (`holdoff_gap` small: 300 UART and 300 SPI frames at the minimum gap) | `make test` |
| Random frames agreeing with the model | 5,000 per protocol and build | 5,000 or more per protocol and build, summed over two seeds (`uart_random`, `spi_random`, `can_random`, `lin_random`, `i2c_random`; the `frames_` fields of their `METRIC` lines) | `make test` |
| sigrok-cli cross-check of the model | values exact, positions within a bit plus 2 samples | 1,600 of 1,600 frames, 320 each of UART, SPI, I2C, CAN and LIN | `make xcheck` |
| Mutants | every one killed or proved equivalent | 43 of 54 rows killed, 1 proved equivalent by eqy, 2 waived, 8 lines gone (see `dv/mutants/results.md`) | `make ci`, `make mutants` |
| 64 MHz at the slow corner, pre-placement | no negative slack, 1.56 ns kept for wires | missed in `lvt_bitrec` and margin missed in `lvt_seq` (below) | `make synth-unit` |
| Self-test stuck-at coverage | at least 90% | 59.2% on a sample of 512 faults with the test points, before the condition maps were observed (see Known issues); 37.3% on 8,192 faults without them | `make bist-coverage BIST_COV_ARGS="--sample 512 --sample-seed 3 --jobs 2"` with the stream check off; `--sample 8192 --sample-seed 3 --jobs 7` before |
| Formal proofs at small sizes, each bounded proof with its depth | every proof passes | 5 of 5 proofs pass, 3 unbounded and 2 bounded (depths 7 and 8), in 258 s of wall time and 171 s of CPU with 2 jobs on the shared machine at a load average of about 20 on 8 cores (see the test plan's Formal properties) | `make formal` |
| Line and branch coverage of `rtl/` | at least 90% each, every covergroup bin hit | 99.8% of lines, 99.4% of branches, 142 of 142 bins hit, on the unit suites and 74 top-level runs (see Coverage) | `make coverage` (its steps run by hand) |
| Self-test stuck-at coverage | at least 90% | 37.3% on a sample of 8,192 faults (see Self-test fault coverage) | `make bist-coverage BIST_COV_ARGS="--sample 8192 --sample-seed 3 --jobs 7"` |

`make synth-unit` times each unit alone with the large build's parameters
(Yosys with the slang front end, IHP SG13G2 standard cells, OpenSTA without
placement or parasitics, 15.625 ns clock). The whole build (`make synth`) was
not run again after these changes.

| Unit | Cells | Area (µm²) | Setup slack, slow (ns) | Hold slack, fast (ns) |
| --- | --- | --- | --- | --- |
| lvt_bitrec (one slot) | 50,742 | 528,343 | -0.026 | 0.107 |
| lvt_slot (bit recovery, decoders, field-event register) | 56,085 | 588,172 | -0.412 | 0.107 |
| lvt_seq | 85,515 | 1,006,597 | 0.608 | 0.107 |
| lvt_tree | 64,265 | 723,914 | 4.400 | 0.107 |
| lvt_front | 21,067 | 330,535 | 8.897 | 0.107 |
| lvt_regs | 22,083 | | 6.686 | 0.107 |
| lvt_bist | 24,631 | 402,774 | 2.225 | 0.107 |

The decoders inside the slot have 2.342 ns (`lvt_dec_async`) and 5.336 ns
(`lvt_dec_sync`) of slack, and the field-event register (BILBO) 2.690 ns.
The rows come from separate runs on the way to this version: `lvt_bitrec`
after the last bit-recovery change, `lvt_slot` after the self-test was
added, `lvt_regs` after its self-test ports, `lvt_tree` after the weighted
TREE session and the tree folds, `lvt_seq` and `lvt_bist` after the
observation points and mask sets (before the condition maps were added to
the observation), and `lvt_front` from an earlier version (the area of
`lvt_regs` was not noted). Before the observation points `lvt_seq` had
83,055 cells, 963,020 µm² and 1.022 ns, and `lvt_bist` 24,575 cells and
2.230 ns, measured again in the same session. The worst `lvt_seq` path is
the same in both (state register through the step chain to the overrun
flag). The worst `lvt_bist` path runs from a field generator register to
its output port, and its worst register-to-register path has 5.960 ns
(6.237 ns before). No memory is inferred.

## Self-test fault coverage

`make bist-coverage` measures the single stuck-at coverage of the TREE
self-test session on `lvt_tree` and `lvt_seq` of the large build. It runs
outside `make ci` and needs Yosys, Verilator and a Python of 3.12 or newer on
the path (`BIST_PYTHON`), from which it makes a virtual environment with
kyupy 0.0.6 and numba under `build/bist_coverage/venv`. Yosys maps the two
units to simple gates. A Verilator testbench runs the RTL session, and its
tree and sequencer inputs are checked word by word against the stimulus that
`dv/bist_coverage/patterns.py` builds from the specification. kyupy then
simulates the faulty machines with fault dropping against the record MISR
input. A fault is dropped at the first word whose MISR input differs from the
good machine's, which ignores later cancellation in the MISR (about 2^-64)
and aliasing in the 32-bit signature shift (about 2^-32).
`BIST_COV_ARGS=--sample N` runs a uniform sample of N collapsed faults, and
`--jobs J` splits them over J forked workers.

The rows below were measured before the observation points and mask sets,
and the signature and netlist figures no longer hold for the current RTL.

| Measure | Value |
| --- | --- |
| Netlist | 235,262 gates, 5,320 flip-flops |
| Collapsed faults (fanout-free wires, buffers and inverters, controlling inputs) | 684,513 |
| Signature, seed 1, 65,536 words | 0x5EFBDC10 from the netlist, the RTL and the model |
| Good machine, seed 1 | 128 test configurations, 419 triggers, 412 re-arms, all 8 states and HOLDOFF reached, no word over 4 branches |
| Coverage, uniform sample of 8,192 faults (seed 3) | 37.3%, 95% interval 36.2% to 38.3% (`lvt_tree` 56.4%, `lvt_seq` 18.4%) |
| Run time of that sample | 33 minutes with 7 jobs on 8 shared cores |
| Full run | about 126 hours on one core (estimate from the sample), not run |

The previous TREE session (4,096-word periods, uniform configuration fields,
a 64-bit record MISR on the sequencer result and fire fold only) reached 7.7%
on a sample of 2,048. We then measured variants of the stimulus on samples of
512 faults before choosing this one, each with a copy of `patterns.py` and of
the netlist wrapper changed for the variant (not kept in the repository):
512-word periods alone gave 15.4%, with
weighted comparator, condition, counter and timer fields 17.6%, with more
lanes and qualifier events 21.9%, with reference instances 24.8%, and with
the source and field folds 31.8%. The comparator folds added about one point
on that sample size. The sequencer stays low because most of its logic is the
table of first branches for every state and entry position inside a word, and
a word rarely takes more than one or two branches.

## Coverage

`make coverage` builds every unit testbench and both top-level testbenches
with Verilator's line coverage, and the top level also with the covergroups of
the test plan's cover points (`dv/tb/lvt_tb_cover.svh`). Every run writes its
own coverage file to `build/coverage`, and `dv/coverage/report.py` merges them
with `verilator_coverage` and reports the lines and branches of `rtl/`, per
file and in total, and the hits of every covergroup bin. `make ci` runs its
tests once, with coverage on, and prints the same report. The test plan
(Coverage) defines what counts as a line and a branch, and
`dv/coverage/exclusions.txt` holds the exclusions, each with its reason.

The figures below were measured on the RTL of this branch's base, before the
bit-recovery and self-test changes that follow it. The machine was shared at a
load average of about 20 on 8 cores, so the top-level list did not finish in
the time we had. We ran the steps of `make coverage` by hand: every unit
script with `LVT_COVERAGE` set, and `make -f dv/dv.mk run-list COVERAGE=1` on
parts of `dv/tests/tests.list`, then
`python3 dv/coverage/report.py build/coverage --suites "top-large top-small bist bitrec can dec front regs seq tree"`.
`make coverage` and `make ci` were not run as a whole.

| Measure | Target | Measured |
| --- | --- | --- |
| Lines of `rtl/` | at least 90% | 99.8% (3,221 of 3,227) |
| Branches of `rtl/` | at least 90% | 99.4% (1,168 of 1,175) |
| Files below 90% | | `lvt_regs_check.sv` branches, 88.9% (16 of 18) |
| Exclusions | each with a reason | 4 entries, 8 points |
| Covergroup bins | every bin hit | 142 of 142 hit |

The runs were every run of the eight unit scripts in both builds, 72 of the
88 top-level runs of the list as it was (every directed run of both builds,
`spi_random` large seed 2, `uart_random` large seed 1, `spi_random` small seed
4 and `can_random` small seed 202), and two runs of the small build with the
changed testbench below (`wide_holdoff` seed 48 and `bist_slot` seed 302). The
other 16 random runs were not measured. The covergroup
counts of the 10 self-test runs were dropped before the report, because
their files held garbage counts of up to 2^32-1. Those runs swap their test
environment, and we take the counts to come from the covergroups of the freed
one. Their line and branch counts were kept. The testbench now keeps one
covergroup object for the whole run, and `bist_slot` small with it wrote
counts of at most 12.

Lines and branches that no run reached:

- `lvt_regs_check.sv`: the item of `field_defined` for `BITRATE_ERR`,
  `QUAL0`, `QUAL1`, `TIMER0` and `TIMER1`, and its default, so no commit with
  a comparator on one of those ids or on an undefined id was made.
- `lvt_bitrec_nco.sv`: both saturation branches of the phase-error helper,
  and the else of the lane limit (`lanes_used < DECISION_LANES`).
- `lvt_bitrec_spi.sv`: the overflow of the SPI decision lanes.
- `lvt_bitrec_line.sv`: the saturation of the recessive-time count.

Before `wide_holdoff`, four bins had no hit in the list: a qualifier margin
of 255, a pulse limit of 2^32-1, an event holdoff of 2^24 and a timer of SPC
samples. `seq_random` draws them in a few percent of its configurations and
did not in its 10 per build. `wide_holdoff` hits all four, and it has run in
the small build only (237 records, all matched). The large build has not been
built with it.

Overhead of the coverage flags, in CPU seconds (user and system for builds,
user for runs), measured side by side on the shared machine:

| Build or run | Without | With | Increase |
| --- | --- | --- | --- |
| `tree` unit testbench, large build (C++ at -O0) | 72.3 | 91.7 | 27% |
| `tree` unit, `random` seeds 1 and 2 | 3.19, 2.91 | 3.61, 3.59 | 18% |
| `can` unit, both builds and 8 runs | 48.7 | 66.7 | 37% |
| Top-level testbench, small build | 211.3 | 229.0 | 8% |
| Top level, small: `spi_cs_drop`, `uart_boundary_two`, `late_bubble` | 14.4, 7.8, 8.8 | 19.7, 9.7, 14.0 | 40% |

The top-level covergroups and the model's field log that feeds them are
compiled into every top-level run, with or without the flags. The large
top-level build took 555 CPU seconds with the flags, against 381 in the CI
table above, which came from a different run. On these figures the tests of
`make ci` need roughly 30% to 40% more CPU time with coverage on, so a 2-core
`make ci` may come to about 90 minutes of its 120. This is an estimate, not a
measurement.

## Running

The test command is `make ci`, which runs `lint`, `elab`, `test` with
coverage on, the coverage report and the mutant rows as one set of jobs. `.ci/run` installs the Debian packages it needs (`sigrok-cli`
and `ccache` among them) and calls it. Verilator 5.052, slang and Yosys with
`read_slang` must be on the path.

| Target | What it runs |
| --- | --- |
| `make ci` | `lint`, `elab`, `test` with coverage on and the mutant rows as one set of jobs on `JOBS` processes (`nproc` by default), longest first, each unit's mutant rows after that unit's suite has passed, then their reports in that order, the coverage report after the tests |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make elab` | Yosys `read_slang` of each build, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit testbenches, the model self-test, the sigrok-cli cross-check and the top-level runs of `dv/tests/tests.list` in both builds, with logs in `build/logs` and `build/tb-runs` |
| `make coverage` | the jobs of `make test` with coverage on, then the line, branch and covergroup report of `rtl/` (see Coverage) |
| `make xcheck` | sigrok-cli cross-check of the model's UART, SPI, I2C, CAN and LIN fields |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on its own copy against the row's short unit test, or the rows in `MUTANT="m07 m08"` |
| `make test-long` | the top-level long tier, with frames near 2^24 samples per bit (not in CI) |
| `make synth-unit` | Yosys synthesis and OpenSTA of bit recovery, slot, sequencer, tree, front end and registers alone, failing below the 1.56 ns kept for wires (not in CI) |
| `make synth` | the same for the whole large build (not in CI) |
| `make mutants-ci` | the mutant share of `make ci` alone, with the unit suites that its rows wait for |
| `make bist-coverage` | stuck-at fault simulation of the TREE self-test session with kyupy (not in CI, see Self-test fault coverage) |
| `make formal` | SymbiYosys proofs of the sequencer, comparator, stamp and register properties at small sizes, two at a time, with engine, depth, result and wall time of each (see the test plan's Formal properties) |
| `make formal-known` | the proofs that fail on the current RTL (`dv/formal/known.list`) |

The known failures are in `dv/tests/tests_known.list`, each with its reason,
and run with `make -f dv/dv.mk run-list LIST=dv/tests/tests_known.list`.

### CI time

`make ci` ends with its wall time, the CPU seconds of all its jobs and the
load average. Each job also leaves its wall, user and system seconds in
`build/logs/*.time`, each top-level testbench build in `build/tb-*/build.time`
and each top-level run its wall and user seconds in
`build/tb-runs/*.result.time`. The machine is shared, so we compare runs by
CPU time. On 2 dedicated cores a run needs at least half of it.

The jobs are started longest first. The top-level runs of each build have a
make of their own, which shares the job slots, builds its testbench and then
starts the random runs ahead of the directed ones. The 5,000 random frames
per protocol and build are split over two seeds of 2,500, which can run side
by side, and the summary in `build/logs/top.log` gives their sum per test and
build (the `frames` lines).

CPU seconds of each job (user and system, user only for the top-level runs)
from `.ci/run` in a clean clone with 2 jobs:

| Job | CPU (s) |
| --- | --- |
| Top-level testbench builds, large and small | 381, 175 |
| Top-level random runs, large (4 of 2,500 frames) | 482 |
| Top-level directed runs, large (22) | 396 |
| Top-level random runs, small (4 of 2,500 frames) | 170 |
| Top-level directed runs, small (23) | 101 |
| `bitrec` unit | 596 |
| `seq` unit | 221 |
| `dec` unit | 113 |
| `tree` unit | 112 |
| `regs` unit | 82 |
| `front` unit | 65 |
| `can` unit | 25 |
| `model` | 29 |
| `xcheck` | 33 |
| `lint`, both builds | 37 |
| `elab`, both builds | 45 |
| Total (`make ci`) | 3,072 |

Notes on these figures:

- Most of the unit time is C++ compilation. The bit recovery testbench stays
  at -O1, although its two builds take most of the suite's 596 s. At -O0
  the large build took 91 s of CPU, but `period_max` ran more than 7 times longer
  (stopped at 197 s against 29 s).
- With 8 jobs the longest chain is the large testbench build followed by its
  longest random run (`spi_random`, 126 s), which we estimate at about 350 s
  on idle cores from the CPU figures. That is close to the 384 s that 3,072 CPU seconds need on 8 cores, so the total
  CPU time decides. We have not measured an 8-job run since these changes.
- A top-level run waits for z3 at every `randomize()` call, because Verilator
  runs the solver as a separate process. On a loaded machine each round trip
  waits for a time slice, and a run's wall time was up to 13 times its CPU
  time (`commit_armed` small: 576 s against 44 s). Wall times from a shared
  machine therefore say little about a dedicated one.

| Run | Cores | Jobs | Load average | Wall | CPU |
| --- | --- | --- | --- | --- | --- |
| `.ci/run` in a clean clone, empty HOME, under `taskset -c 0,1` | 2 | 2 | 5 to 21 on 8 cores, mean 14.5 | 3,694 s | 3,072 s |
| `.ci/run` in a clean clone, empty HOME, with the self-test tests, the CAN, LIN and I2C random runs and the mutant share | 8 | 8 | about 9 at the end | 1,139 s | 6,312 s |
| `.ci/run` in a clean clone, empty HOME, after the weighted TREE session and `bist_reset` | 8 | 8 | 6.8 at the end | 1,191 s | 6,661 s |
| The same commit under `taskset -c 0,1`, nothing else running | 2 | 2 | 1.8 at the end | 4,099 s | 5,670 s |

The load average is the 1-minute figure. Every suite passed in every run.
The first was made before the units were put in order of their CPU time, a
change that leaves the CPU time as it is, and before the self-test tests, the
CAN, LIN and I2C random runs and the mutant share (1,921 CPU seconds) joined
`make ci`. The per-job table above is from that first run. The wall and CPU
figures of the last two rows are those that `make ci` prints, and the whole
`.ci/run` on 2 cores took 68 minutes, inside its 120-minute limit.

## Known issues

Each line is a test that fails, a target that is missed, or a feature not
built yet, with its reason.

- `lvt_bitrec` misses 64 MHz at the slow corner. After two rounds of
  restructuring in an earlier change and two more since, `make synth-unit`
  gives -0.026 ns for one slot's bit recovery alone, from `u_nco.quiet_q` to
  `u_nco.decided_point_q[3]` through 64 cells, and -0.412 ns inside
  `lvt_slot`. The restructure also took one slot from 20,121 to about 50,700
  cells.
- `lvt_seq` meets 64 MHz before placement (1.022 ns in `make synth-unit`,
  through the branch loop into `fresh_q`) but not the 1.56 ns kept for wires,
  after two rounds in an earlier change and two since. The sequencer grew
  from 62,704 to 83,055 cells.
- The comparator area was not reduced. A version with per-weight tables of
  A and B was larger (67,077 cells against 63,480 for `lvt_tree`), because
  Yosys already shares each lane's masks across a slot's four comparators,
  and the format rules added about 5,300 cells.
- The large build is far larger than the 40,000 cells first estimated (the
  unit figures above add up to roughly 430,000 cells), the whole build was
  not synthesized again, and the layout target `make pnr` has not been built
  or run.
- The self-test misses its 90% stuck-at target after three rounds of work.
  With the observation points of the steps, the first-branch table and the
  counter, timer and holdoff values, and the deterministic mask sets, a
  uniform sample of 512 faults (sample seed 3) gave 59.2% (95% interval
  54.9% to 63.4%), with `lvt_seq` at 61.7% and `lvt_tree` at 56.0%. That run
  used the `bist-coverage` flow with two local changes that are not
  committed: the stream check was off, because `patterns.py` did not yet
  follow the mask sets, and `faultsim.py` observed the wrapper's
  `record_term_o`. The condition maps in the observation vector came later
  and were not in that netlist. The comparators (`lvt_tree`) and the wide
  adders and compares of the counters still hold most undetected faults, and
  the comparators' internal compare state is not observed. The full fault
  run was not made.
- The observation points cost `lvt_seq` 0.414 ns of setup slack (1.022 ns
  to 0.608 ns at the slow corner, `make synth-unit`), although they were
  meant to add nothing to the loop path. The worst path is the same step
  chain as before. A local variant without the step registers, with the
  condition maps, gave 0.610 ns and 87,494 cells, so the step taps are not
  the cause. Whether the table and condition folds, the module split or
  ABC's mapping cost the slack was not isolated.
- After a CAN error the decoder needs 11 recessive decisions before the next
  start of frame, as the architecture asks. A frame that starts in the third
  intermission bit after an error frame, or at -3% after one, comes after
  only 9 or 10 decisions and is lost. An earlier change had lowered this to 9
  after the second review's case, and a later one returned to 11.
- A CAN receiver 3% slow with a 75% sample point puts its sample past the
  bit end within the ten bits between falling edges, so it cannot keep
  back-to-back frames under the specification's rules. `can_back_to_back`
  runs at a 50% sample point, and the design review's case at 75% is not run.
- In the large build a false start takes one of the three decision steps of
  its word, so a word that also holds three real decisions places the last at
  the first sample of the next word. It needs a one-sample glitch right after
  a stop bit and edges about 6 samples apart. No test covers it.
- Eight mutant rows have lost their line to later rewrites (m08, m09, m10,
  m18, m19, m25, m28 and m29). They stay in the table, which only grows, and
  each has a replacement drawn from its own file (m54 for m29). Two rows are
  waived (m36, whose register's reset value is never read, and m39,
  equivalent only while the front's edges follow its levels, which eqy
  cannot assume).
- `make ci` took 1,191 s with 8 jobs and 4,099 s on 2 cores in the last
  clean-clone runs, against the ten-minute aim. The 2-core run fits the
  120-minute limit of `.ci/run` with about 50 minutes to spare.
- The per-landing top-level tests reach 65,536 samples per bit. Frames at
  exactly 2^24 run in the bitrec unit test and in `make test-long`. The full
  counter run to 2^24 events took 35 minutes at the top level (`wide_limits
  +FULL`, large build, in `make test-long`) and about 9 minutes in the
  sequencer unit test with `LONG=1`.
- sigrok-cli's can decoder checks neither CRC nor stuffing, so CAN CRC and
  stuff errors are compared with the generated stream only, and remote frames
  in the cross-check use DLC 0.
- There is no `coverage` target yet, `make formal` is not part of `make ci`,
  and the synthesized netlist has not been simulated except for the two
  self-test units in `make bist-coverage`.
- `lvt_regs` copies the shadow of `MODE` to the active set at a self-test
  session's commit, which the specification defines as a commit without a
  shadow copy. We know of no effect at the block's ports, because the
  sequencer ignores single shot during a session and is disarmed after it.
  The strict proof fails (`make formal-known`), and `make formal` and the
  bound simulation checks allow the copy at a session's commit.
- The formal proofs see the sequencer state only as `state_o`, an encoded
  index, so "one state at a time" is proven only as far as that port shows
  it (state in range, no state beside a pseudo-state). The re-arm after event
  holdoff, the `CAN_ID` and `I2C_ADDR` formats, error and marker comparators,
  self-test sessions and two commits in flight at the sequencer are outside
  the proofs (see the test plan).
- The coverage was measured on the unit suites and 74 top-level runs, with 16
  random runs of the list left out, and `make coverage` and `make ci` with
  coverage on have not been run as a whole, so the time of `make ci` is
  estimated only (see Coverage). `wide_holdoff` runs in the small build only,
  because the large build was not built with it in time.
- There is no `formal` target yet, and the synthesized netlist
  has not been simulated except for the two self-test units in
  `make bist-coverage`.
- Pulse-width saturation at 2^32-1 is not exercised, because it needs a pulse
  of about four seconds of samples.
