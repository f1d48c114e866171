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
  floor, up to 3 (2) decisions per slot per clock. The top-level tests reach
  65,536 samples per bit, and the bitrec unit test runs frames at exactly
  2^24.
- UART with 5 to 9 data bits, none, even, odd, mark or space parity, 1 or 2
  stop bits, and parity, framing and break errors.
- SPI with CPOL and CPHA, MSB or LSB first, 4 to 32-bit words, CS polarity,
  word occurrence, CS released mid-word and bit-rate errors.
- Four comparators per slot (mask equal, mask not equal, in range, out of
  range), decided bit-serially at the deciding bit, and a two-level AND/OR tree
  over slots and two qualifiers for each of 8 (4) conditions.
- Setup/hold qualifiers after the operating margin of the BASTION WP4
  deliverable (Measuring Operating Margin) and pulse-width qualifiers.
- An 8 (4) state sequencer with four branches per state (advance, trigger,
  restart), counter-limit and timeout branches, within and after windows,
  event counters up to 2^24, timers and holdoff up to 2^40-1 samples, event
  holdoff, single shot, and up to 4 taken branches per clock with a sticky
  overrun beyond that.
- A trigger record of 48-bit timestamp, state, source and field id on
  `trigger_o`, 12 clocks after the word holding the deciding sample.
- APB4 registers with shadow and active copies, a range check that refuses
  bad commits, a flush on every commit, snapshot reads of the 48-bit
  timestamps, and an interrupt.

The CAN, LIN and I2C decoders are in the RTL and pass their unit testbench,
but their bit recovery modes are not built, so a slot set to them decodes
nothing at the top level (see Known issues).

## Measured results

Figures from the top-level tests are printed by every run of `make test`
(the `METRIC` lines and the per-test summaries in `build/tb-runs`).

| Figure | Target | Measured | Target that measures it |
| --- | --- | --- | --- |
| Record latency after the deciding word, no bubble after it | 12 clocks | 12 clocks in every record of every top-level test, both builds, UART at 8 to 65,536 samples per bit and SPI | `make test` |
| Timestamp error against the model | 0 samples | 0 samples | `make test` |
| Re-arm after holdoff expiry | within 2 clocks | 0 clocks late for every re-arm (`holdoff_edge` large: 442 re-arms, 277 with the match in the expiry word) | `make test` |
| Frames missed at minimum gap with holdoff of SPC samples | none | none of 150 UART and 150 SPI frames per build (`holdoff_gap`) | `make test` |
| Random frames agreeing with the model | 5,000 per protocol and build | large: 5,000 UART, 5,031 SPI; small: 5,000 UART, 5,000 SPI | `make test` |
| sigrok-cli cross-check of the model | values exact, positions within a bit plus 2 samples | 640 of 640 frames (UART, SPI) | `make xcheck` |
| Mutants | every one killed or proved equivalent | 27 of 30 killed on the drawn commit, 1 proved equivalent with eqy, 2 killed later by new tests | `make mutants` |
| 64 MHz at the slow corner, pre-placement | no negative slack | see Known issues | `make synth`, `make synth-unit` |
| Self-test stuck-at coverage | at least 90% | not built | |

`make synth` on the large build (Yosys with the slang front end, IHP SG13G2
standard cells, OpenSTA without placement or parasitics, 15.625 ns clock):

| Unit | Cells | Area (µm²) | Setup slack, slow (ns) |
| --- | --- | --- | --- |
| lvt_bitrec (4 slots) | 80,208 | 865,750 | -1.033 |
| lvt_seq | 61,987 | 738,082 | -0.392 |
| lvt_tree | 63,412 | 673,751 | 6.792 |
| lvt_regs | 21,378 | 463,745 | 9.656 |
| lvt_front | 21,028 | 330,660 | 11.071 |
| decoders, field-event registers, slot glue | 17,625 | 201,994 | 5.506 |
| lvt_stamp and the rest | 599 | 14,018 | 6.680 |
| Total | 266,237 | 3,287,998 | WNS -1.033, TNS -77.3 |

Hold slack is positive at both corners (0.250 ns slow, 0.107 ns fast) and
the fast corner has no setup violation. No memory is inferred.

## Running

The test command is `make ci`, which runs `lint`, `elab` and `test`. `.ci/run` installs the Debian packages it needs (`sigrok-cli`
among them) and calls it. Verilator 5.052, slang and Yosys with `read_slang`
must be on the path.

| Target | What it runs |
| --- | --- |
| `make ci` | `lint`, `elab`, `test` and `mutants` as one set of jobs on `JOBS` processes (`nproc` by default), longest first, then their reports in that order |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make elab` | Yosys `read_slang` of each build, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit testbenches, the model self-test, the sigrok-cli cross-check and the top-level runs of both builds, with logs in `build/logs` and `build/tb-runs` |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on its own copy against the row's test, or the rows in `MUTANT="m07 m08"` |
| `make xcheck` | sigrok-cli cross-check of the model's UART and SPI fields |
| `make test-long` | the top-level long tier, with frames near 2^24 samples per bit (not in CI) |
| `make synth` | Yosys synthesis of the large build for IHP SG13G2 and OpenSTA at the slow and fast corners (not in CI) |

## Known issues

Each line is a test that fails, a target that is missed, or a feature not
built yet, with its reason.

- `lvt_bitrec` misses 64 MHz at the slow corner after two rounds of
  restructuring. `make synth` gives -1.033 ns in the large build (139
  failing endpoints, pre-placement, no parasitics) and `make synth-unit` gives
  -0.613 ns for one slot alone, from `u_nco.ending_q` to `u_nco.event_point_q`
  through about 60 cells of the in-word NCO step.
- `lvt_seq` misses 64 MHz at the slow corner after two rounds. `make synth` gives -0.392 ns in the large build (58
  failing endpoints), from `state_o` through the first step and the table
  lookups to the small counter registers (55 cells).
- The large build is far larger than the 40,000 cells first estimated
  (266,237 cells and 3.29 mm² in `make synth`), and the layout target
  `make pnr` has not been built or run.
- CAN, LIN and I2C are not available at the top level. Their decoders pass
  the decoder unit testbench, but bit recovery has no CAN, LIN or I2C mode,
  their field events are not in the specification, the model or the
  cross-check, and the comparators do not yet hold a CAN identifier until IDE
  or an I2C address until its format is known. The I2C decoder's one frame
  start per word assertion fires when a START and a repeated START fall in one
  word.
- The self-test (pattern generators, BILBO, MISRs, sessions, signatures and
  the kyupy coverage run) is not built. `IRQ_STATUS` bit 1 is reserved for it.
- The per-landing top-level tests reach 65,536 samples per bit. Frames at
  exactly 2^24 run in the bitrec unit test in CI and in `make test-long`,
  which CI does not run. The large build's full counter run to 2^24
  (`wide_limits +FULL`) was not completed.
- `make ci` misses the ten-minute aim. In a clean clone with 8 jobs, at a
  load average of 14 to 25 from other work, it had passed lint, elab and
  seven of the nine suites after 24 minutes, with 12 of the 32 top-level runs
  and the mutant table still running, and it was stopped there. A full run
  with 2 cores has not been measured.
- Mutants are not part of CI yet. The sequencer was rewritten after the draw,
  so row m10 no longer finds its line, and no replacement row has been drawn.
  The table has not been run again on the current commit.
- There are no `coverage` or `formal` targets yet, and the synthesized netlist
  has not been simulated.
- `uart_random` in the large build with `+FRAMES=1500` on seed 1 (in
  `dv/tests/tests_long.list`) fails its final STATUS check: STATUS reads
  HOLDOFF where the model says ARMED. Every record matched. The testbench
  compares the live STATUS, which follows the sequencer output stage, with
  the model's state after the last word pushed, so a re-arm still in the
  pipeline can make them differ. The check needs to wait for the pipeline to
  drain, and until that is done this is a testbench fault, not a design one,
  by our reading.
- `sw/lvt_regs.h` is not yet checked against the RTL by a test.
- Pulse-width saturation at 2^32-1 is not exercised, because it needs a pulse
  of about four seconds of samples.
