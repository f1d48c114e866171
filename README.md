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
              lvt_bist (LFSRs, BILBO, record MISR, test points) ──┘      │
                                                      trigger_o, ◄── lvt_stamp
                                                      record_o
```

The specification is `doc/interface.rst`. `doc/test_plan.rst` describes the
model, the tests, coverage and the formal proofs, `doc/design_review.rst`
keeps the review findings with their covering tests, and
`doc/implementation.rst` the synthesis and layout setup. The software
register header is `sw/lvt_regs.h`.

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

Every feature below works in both builds and is checked at the top level
against the reference model.

- Sample input with a valid, and a registered `sample_ready_o` that fixes
  sample 0 after reset.
- Per-channel glitch filter of 0 to SPC samples, a crossbar with inversion
  for three lines per slot, and an edge locator across word boundaries.
- Setup/hold qualifiers after the operating margin of the BASTION WP4
  deliverable (Measuring Operating Margin), and pulse-width qualifiers.
- Bit recovery with a fractional NCO (8 to 2^24 samples per bit, 1/256
  sample resolution), hard sync, SJW-clamped soft resync, the 6-sample
  decision floor and up to 3 (2) decisions per slot per clock. False starts
  take no decision lane. CAN frame starts need 9.5 bit periods of recessive
  line, which separates a frame in the third intermission bit from an
  overload flag.
- UART (5 to 9 data bits, parity, 1 or 2 stop bits), SPI (CPOL, CPHA, bit
  order, 4 to 32-bit words, chip select), I2C (7 and 10-bit addresses,
  repeated START, ACK and NACK), LIN (break, sync, protected identifier,
  classic and enhanced checksum) and classical CAN 2.0A/B (destuffing,
  CRC-15, ACK, stuff and form errors), each with its errors as field events.
- Four comparators per slot (mask equal, mask not equal, in range, out of
  range), decided at the deciding bit, and a two-level AND/OR tree over slots
  and two qualifiers for each of 8 (4) conditions.
- An 8 (4) state sequencer with four branches per state, counters up to
  2^24 events, window timers and holdoff up to 2^40-1 samples, event
  holdoff, single shot, and up to 4 taken branches per clock with a sticky
  overrun beyond that. A local controller per slot holds idle slots and
  restarts the active ones at every commit.
- A trigger record of timestamp, state, source and field id, 12 clocks after
  the word holding the deciding sample.
- APB4 registers with shadow and active copies, a range check that refuses
  bad commits, a flush on every commit, snapshot reads of 48-bit timestamps
  and an interrupt.
- A self-test with SLOT and TREE sessions (LFSR line and field generators,
  the field-event register as a BILBO, a 96-bit record MISR), observation
  points in the sequencer and the comparators folded into the record MISR
  input, and deterministic mask sets in every second 512-word period. Its
  signatures equal the model's.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Record latency after the deciding word | 12 clocks | 12 clocks in every record of every top-level test, both builds | `make test` |
| Timestamp error against the model | 0 samples | 0 samples | `make test` |
| Re-arm after holdoff expiry | within 2 clocks | 0 clocks late in every re-arm (`holdoff_edge`, `holdoff_min`, `event_holdoff`) | `make test` |
| Frames missed at minimum gap with holdoff of SPC samples | none | none (`holdoff_gap`) | `make test` |
| Random frames agreeing with the model | 5,000 per protocol and build | 5,000 per protocol and build, over two seeds (`uart_random`, `spi_random`, `can_random`, `lin_random`, `i2c_random`) | `make test` |
| sigrok-cli cross-check of the model | values exact, positions within a bit plus 2 samples | 1,600 of 1,600 frames, 320 per protocol | `make xcheck` |
| Line and branch coverage of `rtl/` | 90% each, every cover bin hit | 99.6% of lines and 99.2% of branches over 190 unit and top-level runs, 142 of 142 bins hit (exclusions in `dv/coverage/exclusions.txt`) | `make coverage`, `make ci` |
| Formal proofs at small sizes | every proof passes | 5 of 5 (3 unbounded, 2 bounded at depths 7 and 8) | `make formal`, `make ci` |
| Mutants | every one killed or proved equivalent | 41 killed, 0 survived, 3 proved equivalent by eqy, 2 waived, 15 lines gone, of 61 rows, in one `make ci` of this version (see Known issues) | `make mutants`, `make ci` |
| Self-test stuck-at coverage of `lvt_tree` and `lvt_seq` in 65,536 clocks | at least 90% | 63.9% on a uniform sample of 8,192 of this version's 782,873 collapsed faults (95% interval 62.8% to 64.9%), `lvt_seq` 65.0%, `lvt_tree` 62.0%; 61.9% of all 701,121 collapsed faults of the version before; missed | `make bist-coverage` |
| 64 MHz at the slow corner before placement, 1.56 ns kept for wires | no unit below 1.56 ns | missed in `lvt_slot` (bit recovery), every other unit of the table meets it | `make synth-unit` |
| Layout of the small build, unit by unit | routed, no DRC, no negative slack at either corner | `lvt_stamp`, `lvt_front`, `lvt_regs` and `lvt_bist` pass (table in `doc/implementation.rst`); `lvt_tree`, `lvt_seq` and `lvt_slot` are not finished (see Known issues) | `make pnr` |
| Synthesized netlist of the small build from X in Icarus | one top-level test passes, control outputs known after reset | passes, two records checked | `make gls` |

`make synth-unit` times each unit alone with the large build's parameters
(Yosys with the slang front end, IHP SG13G2 cells, OpenSTA without
placement, slow corner, 15.625 ns clock). The `lvt_seq`, `lvt_tree` and
`lvt_bist` rows are from this version's RTL of those units. `lvt_slot` and
bit recovery are unchanged since their rows, `lvt_regs` is from before the
one-line change to its MODE copy, and `lvt_front` from an earlier version.

| Unit | Cells | Setup slack, slow (ns) |
| --- | --- | --- |
| lvt_slot (bit recovery, decoders, field-event register) | 51,752 | -0.990 |
| bit recovery inside one slot | 46,252 | |
| lvt_seq | 108,218 | 2.217 |
| lvt_tree | 64,199 | 4.501 |
| lvt_bist | 25,925 | 2.095 |
| lvt_regs | 22,083 | 6.686 |
| lvt_front | 21,067 | 8.897 |

Hold slack is at least 0.107 ns at the fast corner in every unit. `make synth`
times the whole large build in about 2 hours. Its last run was on the version
before this one (before the comparator and entry-count observation points and
the sequencer's per-state first step): 428,554 cells, -3.054 ns in
`lvt_bitrec` (see Known issues), `lvt_seq` 1.319 ns and every other unit
above 1.56 ns.

The self-test figures come from `make bist-coverage`, which simulates every
collapsed fault, and from `make bist-coverage BIST_COV_ARGS="--sample 8192
--sample-seed 3"` for the sample. The full run on the version before this
one took 6,667 s with 3 jobs (8,130 s of CPU, 86 faults per CPU second) on a
loaded machine, and gave 433,994 of 701,121 faults detected. Its last step,
a check that every fault belongs to `lvt_tree` or `lvt_seq`, failed on
wires from unit ports to wrapper gates, so it printed per-instance rather
than per-unit figures (`u_seq` 63.9%, `u_tree` with its comparators 59.4%,
5,492 faults on such wires not counted in either). The check now takes the
unit from the wire name, and the sample run of this version passed it. The
full run of this version was not made, because the session did not have
the time left. Before the observation points the same sample size gave
37.3%, and 62.3% before the comparator state and the entry counts joined
them.

## Running

The test command is `make ci`. `.ci/run` installs the Debian packages that
it needs (`sigrok-cli`, `ccache`) and calls it. Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys with yices and bitwuzla, and the
OpenROAD flow with the IHP kit must be on the machine.

| Target | What it runs |
| --- | --- |
| `make ci` | lint, elab, the formal proofs, every test with coverage on, the coverage report and the mutant rows, as one set of `JOBS` jobs |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make elab` | Yosys on each build, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit testbenches, the model self-test, the sigrok-cli cross-check and the top-level runs of `dv/tests/tests.list` in both builds |
| `make coverage` | the tests of `make test` with coverage on, then the line, branch and covergroup report |
| `make formal` | SymbiYosys proofs of `dv/formal/proofs.list` |
| `make xcheck` | sigrok-cli cross-check of the model's fields |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against its test, or the rows in `MUTANT="m07 m08"` |
| `make test-long` | the long tier, with frames near 2^24 samples per bit (not in CI) |
| `make synth-unit`, `make synth`, `make synth-small` | synthesis and timing of the units, of the whole large build and of the whole small build (not in CI) |
| `make pnr`, `make pnr-report` | layout of the small build unit by unit and its report (not in CI) |
| `make gls` | the Icarus test of the synthesized small build (not in CI) |
| `make bist-coverage` | stuck-at fault simulation of the TREE session, every collapsed fault (not in CI) |

`make ci` ends with its wall and CPU time (see Known issues for the last
figures). Known failing tests go in `dv/tests/tests_known.list` with their
reasons, and it holds none in this version.

## Known issues

Each line is a missed target, a test or check that fails, or a feature not
built yet, with its reason.

- Bit recovery misses 64 MHz. The loop was rebuilt on tabulated steps, as
  the design review asks, and `make synth-unit` gives -0.990 ns in
  `lvt_slot` (from `u_nco.mode_q` to `u_nco.point_q[7]`, 71 cells through
  the three chained steps) with 46,252 cells of bit recovery per slot,
  against 1.56 ns and at most 20,000 cells. The best of four synthesis runs
  of this structure gave -0.732 ns, on a version with two faults that were
  fixed later. The loop before the rebuild had -0.412 ns and 50,742 cells.
  Each step still compares 8-bit positions against the resync bounds, and
  the three registered tables hold about 3,100 flip-flops. Narrower entries
  and a lookup of the next step's entry for each outcome in parallel are
  the next things to try.
- In the whole large build (`make synth`, version before this one) the
  worst path runs from `penable_i` through the disarm decode and the slot
  restart into the bit recovery tables of slot 2, 65 cells and -3.054 ns.
  A DISARM or commit write restarts the slots in the clock of the write, so
  this path joins the APB input budget to the bit recovery tables. A
  register on the slot restart, with the commit timing checked against the
  specification, is the likely fix and was not tried.
- The self-test misses its 90% stuck-at target after two rounds of test
  points. This version gives 63.9% on a uniform sample of 8,192 of its
  782,873 collapsed faults (95% interval 62.8% to 64.9%, `lvt_seq` 65.0%,
  `lvt_tree` 62.0%), and the full run of every collapsed fault of the
  version before gave 61.9%. The largest undetected groups in this
  version's sample, as a share of all faults, are the comparators (9.0%),
  the first-branch table of the sequencer (5.6%), the counters, timers and
  holdoff (4.4%), the per-state copies of the first step that the timing
  fix added (3.7%), the sequencer's step chain (2.6%), the tree's
  configuration inputs (2.0%) and the conditions (1.9%). About half of the
  comparators of a random period select an error, marker or format field
  that no generated lane carries, so their state observes nothing, and the
  counters and timers still have no control points inside them (their high
  bits come only through the masked configuration). Those two are the next
  things to build. `build/bist_coverage/undetected.tsv` lists every
  undetected fault of a run.
- Layout (`make pnr`) passed for `lvt_stamp` (1,014 cells), `lvt_front`
  (6,131), `lvt_regs` (13,240) and `lvt_bist` (12,125) of the small build,
  each as its own block: every net routed, no router DRC violation,
  and positive setup and hold slack at both corners (`lvt_regs` has the
  least, 1.537 ns of setup at the slow corner). They ran on the RTL before
  this version's comparator and entry-count points, and `lvt_stamp` and
  `lvt_front` before the routing reserves that `syn/config.mk` now sets.
  `lvt_tree` (18,512 cells) and `lvt_seq` (18,381 cells) were stopped in
  global routing unfinished, and `lvt_slot` came out of the flow's
  synthesis with 47,103 cells, past the 40,000 at which a block is laid
  out in parts, so it would need splitting into bit recovery and decoders.
  KLayout DRC and LVS were not run.
- Each unit's layout times its ports against the budget of `syn/pnr.sdc`
  only. The path from the self-test field generators of `lvt_bist` into
  `lvt_tree` (1.656 ns of slack at the `lvt_bist` output in its layout) is
  timed across the two units only before placement, by `make synth-small`.
- `syn/synth.tcl` gives ABC the whole 15.625 ns period as its delay target,
  so ABC stops improving a path once its own estimate is under the period,
  and the 1.56 ns kept for wires is met or missed by the mapping as it
  falls. This may be why the slack of an unchanged unit moved between runs.
- `make gls` simulates the whole small build as the flow synthesizes it,
  not a netlist from layout, because the units are laid out separately.
- The formal proofs see the sequencer state only as `state_o`, an encoded
  index, so "one state at a time" is proven as far as that port shows it
  (state in range, none beside a pseudo-state). The re-arm after event
  holdoff, the `CAN_ID` and `I2C_ADDR` formats, error and marker comparators,
  self-test sessions and two commits in flight are outside the proofs.
- Two mutant rows are waived (m39 and m58, both read as equivalent but not
  proved; reasons in `dv/mutants/waived.tsv`), and 15 rows have lost their
  line to rewrites and stay in the table with replacements drawn from their
  files.
- The comparator area was not reduced. A version with per-weight tables of
  A and B was larger (67,077 cells against 63,480 for `lvt_tree`).
- CAN follows back-to-back frames at 3% only inside the envelope that the
  specification states (SJW of at least 0.3 T, sample point between
  0.27 T + 1 and 0.7 T - 1 samples). A 75% sample point with the bus 3% fast
  is outside it, and the commit does not refuse such a setting.
- After a UART or LIN false start, bit recovery takes the next candidates
  only from the word of the false start's sample and the word before, so an
  earlier edge is skipped. This can only happen with a sample point of more
  than SPC samples.
- The per-landing top-level tests reach 65,536 samples per bit. Frames at
  exactly 2^24 run in the bitrec unit test and in `make test-long`.
- The top-level testbench does not model write-1-to-clear writes to
  `ERROR`, so a test that clears it must call the model's `clear_errors`
  itself or its final `OVERRUN` check compares against a stale bit.
- sigrok-cli's can decoder checks neither CRC nor stuffing, so CAN CRC and
  stuff errors are compared with the generated stream only.
- Pulse-width saturation at 2^32-1 is not exercised, because it needs a pulse
  of about four seconds of samples.
- `make ci` misses its time aims. On this version it took 3,458 s of wall
  time with 8 jobs and 15,278 s of CPU (`.ci/run` on a clean clone, load
  average 9 to 27 while it ran), against half an hour. On 2 free cores the
  same CPU needs at least 7,640 s (127 minutes) plus the solver time of the
  random runs, which the shell's timer does not count, so it would pass the
  120-minute limit of `.ci/run`. That 2-core figure is a projection: a run
  pinned to 2 cores was stopped unfinished. Coverage doubles the CPU time
  of the top-level runs, which are 60% to 70% of the total, and half of the
  bit recovery suite is the compile of its testbench's inlined `initial`
  block (see the test plan's CI time). Mutant rows now reuse their
  baseline's compiled files, which cut their build time by about half.
