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

The documents are in `doc/`. The interface specification defines what is
seen at the ports and registers. The test plan covers the model, the tests,
coverage, mutants, the formal proofs, the self-test fault simulation and the
CI time. The implementation note covers synthesis, layout and the netlist
simulation, and the design review keeps the review findings with their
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

Every feature below works in both builds and is checked at the top level
against the reference model.

- Sample input with a valid, and a registered `sample_ready_o` that fixes
  sample 0 after reset and is low while a self-test session runs.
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
  restarts every slot, idle or active, at the first word of every epoch.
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
| Random frames agreeing with the model | 5,000 per protocol and build | 5,000 per protocol and build, over two seeds (`uart_random`, `spi_random`, `can_random`, `lin_random`, `i2c_random`), and 250 more per protocol and build in a measured run (one of these fails its own check, see Known issues) | `make test` |
| sigrok-cli cross-check of the model | values exact, positions within a bit plus 2 samples | 1,600 of 1,600 frames, 320 per protocol | `make xcheck` |
| Line and branch coverage of `rtl/` | 90% each, every cover bin hit | 99.6% of lines and 99.2% of branches over 215 unit and top-level runs (the 2,500-frame random runs do not measure), 142 of 142 bins hit | `make coverage`, `make ci` |
| Formal proofs at small sizes | every proof passes | 5 of 5 (3 unbounded, 2 bounded at depths 7 and 8) | `make formal`, `make ci` |
| Mutants | every one killed or proved equivalent, at most two waived with a reason | 41 killed, 0 survived, 3 proved equivalent by eqy, 2 waived, 15 lines gone, of 61 rows, in one `make ci` of this version | `make mutants`, `make ci` |
| Self-test stuck-at coverage of `lvt_tree` and `lvt_seq` in 65,536 clocks, uniform sample | at least 90% | 63.6% of a sample of 8,192 of this version's 782,949 collapsed faults (95% interval 62.6% to 64.6%), `lvt_seq` 64.4%, `lvt_tree` 62.2%, missed | `make bist-coverage BIST_COV_ARGS="--sample 8192 --sample-seed 3"` |
| Self-test stuck-at coverage, every collapsed fault | at least 90% | 63.6% of this version's 782,949 collapsed faults (498,302 detected), `lvt_seq` 64.7%, `lvt_tree` 62.0%, missed, with the undetected faults in `build/bist_coverage/undetected.tsv` | `make bist-coverage` |
| 64 MHz at the slow corner before placement, each unit alone, 1.56 ns kept for wires | no unit below 1.56 ns | 2.022 ns in `lvt_seq`, the least of every unit, with 2.093 ns in `lvt_slot` and 2.342 ns in `lvt_bitrec`, met | `make synth-unit` |
| 64 MHz at the slow corner before placement, whole large build | no path below 1.56 ns | 2.186 ns in the bit recovery loop (529,394 cells), met | `make synth` |
| 64 MHz at the slow corner before placement, whole small build | no path below 1.56 ns | 3.507 ns (the bit recovery loop of slot 1), met | `make synth-small` |
| Layout of the small build unit by unit: `lvt_top_ctrl` (the glue of the top), `lvt_stamp`, `lvt_front`, `lvt_regs`, `lvt_bist`, `lvt_tree`, `lvt_seq`, and the slot in twelve parts (seven bit recovery modules, the bit recovery and slot control blocks, both decoders, the field-event register), 19 units | every net routed, no router DRC violation, no negative slack at either corner | all 19 pass in one run from a clean checkout, least setup slack 0.129 ns (`lvt_seq`, slow corner), 0.519 ns in the bit recovery loop (`bitrec_nco`), least hold slack 0.185 ns | `make pnr` |
| Synthesized netlist of the small build from X in Icarus | one top-level test passes, control outputs known after reset | passes on this version's RTL, 10 records checked in 483 clocks, eight of them from frames whose decisions are carried into the upper half of the next word | `make gls` |
| CI wall time | half an hour | 1,096 s with 6 jobs on 6 cores (4,887 s of CPU) from `.ci/run` on a clean clone with an empty HOME, beside a 2-core CI run, met | `make ci` |
| CI wall time, 2 cores | well inside the 120-minute limit of `.ci/run` | 3,258 s (54 minutes, 5,087 s of CPU) from `.ci/run` on a clean clone pinned to 2 cores, beside the 6-core run above, met | `make ci JOBS=2` |

The implementation note gives the unit timing, the layout table and the
netlist test. The test plan gives the coverage exclusions, the mutant
results, the history of the self-test figures and where the CI time goes.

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
| `make pnr`, `make pnr-<unit>`, `make pnr-report` | layout of the small build unit by unit, of one unit, and the report (not in CI) |
| `make gls` | the Icarus test of the synthesized small build (not in CI) |
| `make bist-coverage` | stuck-at fault simulation of the TREE session (not in CI) |

The whole small top has 137,567 cells after synthesis (`make synth-small`),
over the 40,000 cells of one layout run, so `make pnr` lays it out unit by
unit. The units
are the glue of the top (`lvt_top_ctrl`), `lvt_stamp`, `lvt_front`,
`lvt_regs`, `lvt_bist`, `lvt_tree`, `lvt_seq` and the slot in twelve parts,
19 in all, and together they hold every cell of the small build. Each is laid
out on its own with the SDC's budgets at its ports. `make pnr` fails on a
unit that misses a target (negative slack at either corner, a router DRC
violation, an unrouted net, over 40,000 cells) or did not finish. It runs
half as many flows as the machine has cores, two threads each, and took
173 minutes on 8 cores. The large build is synthesized and timed as a whole
(`make synth`, about an hour) but not laid out.

`make ci` ends with its wall and CPU time. Known failing tests go in
`dv/tests/tests_known.list` with their reasons, and it holds one in this
version (see Known issues). In `make ci` the twenty 2,500-frame random runs
use a testbench build without coverage, and a 250-frame random run per
protocol and build measures coverage in their place.

## Known issues

Each line is a missed target, a test or check that fails, or a feature not
built yet, with its reason.

- Bit recovery has 65,067 cells per slot (`make synth-unit`), over the
  20,000 of its budget. Every step of the loop works out its outcomes in
  parallel, which more than doubled the loop's cells.
- The self-test misses its 90% stuck-at target (`make bist-coverage`). About half of the
  comparators of a random period select a field that no generated lane
  carries, and the counters and timers have no control points inside them.
- The slot is laid out as twelve parts, because bit recovery alone is over
  the 40,000 cells of one layout run, and no layout of the whole small top
  (137,567 cells) exists. The unregistered boundaries between the parts are
  timed only against the budgets of `syn/pnr.sdc`.
- KLayout DRC and LVS were not run. The router's own DRC is the only
  physical check.
- Each unit's layout times its ports against the budget of `syn/pnr.sdc`
  only. Paths across units, such as the self-test field generators of
  `lvt_bist` into `lvt_tree`, are timed only before placement by
  `make synth-small`.
- `make gls` simulates the small build as the flow synthesizes it, not a
  netlist from layout, because the units are laid out separately.
- The formal proofs see the sequencer state only as the encoded `state_o`,
  so "one state at a time" is proven only as far as that port shows it.
  The re-arm after event holdoff, the `CAN_ID` and `I2C_ADDR` formats, error and
  marker comparators, self-test sessions, two commits in flight and the slot
  controller outputs are outside the proofs.
- Two mutant rows are waived (m39 and m58), because both read as equivalent
  but neither was proved. Their reasons are in `dv/mutants/waived.tsv`.
- 15 mutant rows have lost their line to rewrites. They stay in the table,
  and replacements were drawn from their files.
- The comparator area was not reduced. A version with per-weight tables of
  A and B was larger on an earlier version (67,077 against 63,480 cells of
  `lvt_tree`, `make synth-unit`).
- CAN follows back-to-back frames at 3% only inside the envelope that the
  specification states, and the commit does not refuse a setting outside it
  (for example a 75% sample point with the bus 3% fast).
- After a UART or LIN false start, bit recovery takes the next candidates
  only from the word of the false start's sample and the word before, so an
  earlier edge is skipped. This can only happen with a sample point of more
  than SPC samples.
- `lin_random` in the large build with seed 263 and 250 frames fails its own
  check that the slot under test gave a record, and is in
  `dv/tests/tests_known.list`. The model and the design agree on all 104
  records of the run.
- The top-level tests of `make test` reach 65,536 samples per bit. Frames at
  exactly 2^24 run only in the bit recovery unit test and in
  `make test-long`.
- The top-level testbench checks the rise of `sample_ready_o` after a
  self-test session only at its `BIST_STATUS` polls, which are 6 to over 100
  clocks apart, so a rise that misses the session end by less than the time
  to the nearest poll is not caught.
- The top-level testbench does not model write-1-to-clear writes to
  `ERROR`, so a test that clears it must call the model's `clear_errors`
  itself, or its final `OVERRUN` check compares against a stale bit.
- sigrok-cli's can decoder checks neither CRC nor stuffing, so CAN CRC and
  stuff errors are compared with the generated stream only.
- Pulse-width saturation at 2^32-1 is not exercised, because it needs a
  pulse of about four seconds of samples.
