# Mutant results

Every row of `mutants.tsv` is a one-line fault with the test that must catch
it. `make mutants` runs the table on its own, and `make ci` runs each unit's
rows once that unit's own suite has passed, in the same job budget. The tests
of a row and its baseline run on a copy of the committed tree under
`build/mutants`, never on `rtl/`.

- Each distinct test first runs once on an unmutated copy (the baseline). A
  row whose baseline fails is not judged. In `make ci` the baseline of a test
  also waits for the unit suite of its testbench and fails when that suite
  fails.
- The row's old text is looked up in the copy, and the match nearest to the
  recorded line is replaced by the new text. Both builds must still parse with
  slang.
- Every row runs one short unit test through `unit.sh`, which compiles one
  unit testbench of `dv/unit` for one build without C++ optimization and runs
  it with the row's plusargs. A comma list in `+test=` runs the tests in turn.
  The Verilator builds of all copies share the ccache in `build/ccache`, so a
  copy recompiles only the files that its change touches.
- Each test runs with a time limit of 1800 s (`TIME_LIMIT`).

| result | meaning | CI |
| --- | --- | --- |
| killed | the test fails on the copy (a mismatch, an assertion or the testbench watchdog) | passes |
| survived (waived) | listed in `waived.tsv` with its reason, at most two rows | passes |
| survived (proved equivalent) | listed in `proved.tsv` after an eqy proof | passes |
| line gone | the old text is no longer in the file | listed and counted, does not fail |
| survived | the test passes on the copy | fails |
| build error, time-out, not run | the row could not be judged | fails |

The table only grows. A row whose line is gone stays in it with that result,
and a replacement is drawn as below.

## Drawing rows

`draw.sh` reads the unit sources at `HEAD`, so the files it draws from must be
committed. It never changes an existing row, and new rows take the next free
ids.

- `bash dv/mutants/draw.sh` tops the table up to `CONTROL` control rows and
  `DATA` data rows (15 each) across all units.
- `ADD_CONTROL=1 ADD_DATA=1 bash dv/mutants/draw.sh rtl/lvt_dec_can.sv` adds
  the given number of rows from the named files, for example for a new unit or
  to replace a row whose line is gone.

After a draw the new rows get a `unit.sh` command and are committed before
they are run.

## Current table

The table has 61 rows. Rows m31 to m53 were drawn on commit 708e398: seven
replace rows whose lines are gone (m31 and m32 for m08 and m18 in
`lvt_cmp.sv`, m33 for m28 in `lvt_cond.sv`, m34 and m35 for m09 and m10 in
`lvt_seq.sv`, m36 for m19 in `lvt_bitrec_nco.sv`, m37 for m25 in
`lvt_bitrec.sv`), and sixteen give one control and one data row to each unit
file added since the first draw (`lvt_bitrec_i2c`, `lvt_bitrec_line`,
`lvt_dec_can`, `lvt_dec_lin`, `lvt_dec_i2c`, `lvt_seq_slot_ctrl`,
`lvt_seq_first`, `lvt_seq_table`). Of the rows once reported lost, m03, m04,
m21, m22, m23 and m24 only moved and still apply.

Row m54 replaces m29, a data row on the reset of `single_shot_sh_q` in
`lvt_regs.sv`. That reset was realigned when the self-test registers were
added, so the row's old text no longer matches. m54 was drawn on commit
d2bfedf with `ADD_CONTROL=0 ADD_DATA=1 bash dv/mutants/draw.sh
rtl/lvt_regs.sv`, one call per lost row as for m31 to m37. The same calls
rerun on a clone at 708e398 give m31 to m37 exactly as they stand in the
table.

Rows m55 to m61 replace seven rows whose lines went with the bit recovery
rebuild and the sequencer split: m03, m04, m21, m22 and m36 (all data rows of
the old `lvt_bitrec_nco.sv`), and m34 (control) and m35 (data) of
`lvt_seq.sv`. The lookup of `run.sh` finds none of their old texts in their
files. Some of the texts now sit in other files (m04 in `lvt_bitrec_spi.sv`,
m22 in `lvt_bitrec_line.sv`, m35 in `lvt_seq_count.sv`), but a row is only
looked up in its own file, so these count as line gone. The replacements were
drawn on commit faf1206 with two calls, one per unit, each keeping the class
of the rows it replaces:

- `ADD_CONTROL=0 ADD_DATA=5 bash dv/mutants/draw.sh rtl/lvt_bitrec_time.sv
  rtl/lvt_bitrec_cand.sv rtl/lvt_bitrec_nco.sv rtl/lvt_bitrec_wide.sv` gave
  m55 to m59 from the files that now hold the old `lvt_bitrec_nco.sv` logic.
- `ADD_CONTROL=1 ADD_DATA=1 bash dv/mutants/draw.sh rtl/lvt_seq_count.sv` gave
  m60 and m61 from the file that now holds the hold-off and timer logic of
  `lvt_seq.sv`.

The script gave these rows the top-level list as their test, because the bit
recovery unit script takes its sources from `rtl/large.f` and no longer names
them. Before the table was committed each new row got the `unit.sh` command of
the other rows of its unit.

Row tests by testbench:

| testbench | rows | command |
| --- | --- | --- |
| front | m01, m02 | `unit.sh front large -GCLOCKS=5000` |
| bitrec | m03, m04, m19, m21 to m23, m25, m36, m37, m40, m41, m55 to m59 | `unit.sh bitrec large` with the ten short tests (`boundary`, `period8`, `can_error`, `can_boundary`, `lin`, `uart_restart`, `spi_random`, `spi_fast`, `sjw_clamp`, `reset_idle`) |
| dec | m05, m06, m13 to m17, m38, m39, m44 to m47 | `unit.sh dec large +phases=40 +transfers=300 +i2c_address_stops +lin_idle_markers` |
| can | m42, m43 | `unit.sh can large +frames=200` |
| tree | m07, m08, m18, m20, m27, m28, m31 to m33 | `unit.sh tree large` with `random` (2,000 words) and the eight directed tests |
| seq | m09, m10, m24, m34, m35, m48 to m53, m60, m61 | `unit.sh seq large +configs=10 +words=300` |
| regs | m11, m12, m26, m29, m30, m54 | `unit.sh regs large` |

## Run on the current commit

The fifth pass ran the 31 rows of the bit recovery and sequencer groups (m38
and m39 among them, which use the decoder testbench) with `nice -n 10 make
mutants JOBS=2 MUTANT="..."` on commit 9cd96d3, the commit that added m55 to
m61 and brought the source lists of `unit.sh` in line with the split units.
The other 30 rows were not rerun, and their results are those of the fourth
pass on commit 399d124. The bit recovery and sequencer baselines passed. The
decoder baseline failed (see below), so m38 and m39 were not judged.

| id | file | class | operator | result | commit |
| --- | --- | --- | --- | --- | --- |
| m01 | `lvt_qualifier.sv` | control | or_to_and | killed | 399d124 |
| m02 | `lvt_qualifier.sv` | control | invert_condition | killed | 399d124 |
| m03 | `lvt_bitrec_nco.sv` | data | one_to_zero | line gone | 9cd96d3 |
| m04 | `lvt_bitrec_nco.sv` | data | one_to_zero | line gone | 9cd96d3 |
| m05 | `lvt_dec_sync.sv` | control | invert_condition | killed | 399d124 |
| m06 | `lvt_dec_sync.sv` | control | invert_condition | killed | 399d124 |
| m07 | `lvt_cmp.sv` | control | invert_condition | killed | 399d124 |
| m08 | `lvt_cmp.sv` | data | and_to_or | line gone | 399d124 |
| m09 | `lvt_seq.sv` | control | zero_to_one | line gone | 9cd96d3 |
| m10 | `lvt_seq.sv` | data | lor_to_land | line gone | 9cd96d3 |
| m11 | `lvt_regs_check.sv` | data | zero_to_one | killed | 399d124 |
| m12 | `lvt_regs_check.sv` | control | invert_condition | killed | 399d124 |
| m13 | `lvt_dec_lin.sv` | control | eq_to_ne | killed | 399d124 |
| m14 | `lvt_dec_i2c.sv` | data | eq_to_ne | killed | 399d124 |
| m15 | `lvt_dec_lin.sv` | control | one_to_zero | killed | 399d124 |
| m16 | `lvt_dec_lin.sv` | control | invert_condition | killed | 399d124 |
| m17 | `lvt_dec_lin.sv` | control | invert_condition | killed | 399d124 |
| m18 | `lvt_cmp.sv` | control | lor_to_land | line gone | 399d124 |
| m19 | `lvt_bitrec_nco.sv` | data | zero_to_one | line gone | 9cd96d3 |
| m20 | `lvt_cmp.sv` | control | land_to_lor | killed | 399d124 |
| m21 | `lvt_bitrec_nco.sv` | data | and_to_or | line gone | 9cd96d3 |
| m22 | `lvt_bitrec_nco.sv` | data | and_to_or | line gone | 9cd96d3 |
| m23 | `lvt_bitrec.sv` | control | invert_condition | killed | 9cd96d3 |
| m24 | `lvt_seq.sv` | data | zero_to_one | killed | 9cd96d3 |
| m25 | `lvt_bitrec.sv` | control | land_to_lor | line gone | 9cd96d3 |
| m26 | `lvt_regs.sv` | data | one_to_zero | killed | 399d124 |
| m27 | `lvt_cmp.sv` | data | lor_to_land | killed | 399d124 |
| m28 | `lvt_cond.sv` | data | land_to_lor | line gone | 399d124 |
| m29 | `lvt_regs.sv` | data | zero_to_one | line gone (replaced by m54) | 399d124 |
| m30 | `lvt_regs_cfg.sv` | data | zero_to_one | killed | 399d124 |
| m31 | `lvt_cmp.sv` | control | one_to_zero | killed | 399d124 |
| m32 | `lvt_cmp.sv` | data | eq_to_ne | killed | 399d124 |
| m33 | `lvt_cond.sv` | data | zero_to_one | killed | 399d124 |
| m34 | `lvt_seq.sv` | control | eq_to_ne | line gone | 9cd96d3 |
| m35 | `lvt_seq.sv` | data | zero_to_one | line gone | 9cd96d3 |
| m36 | `lvt_bitrec_nco.sv` | data | zero_to_one | line gone | 9cd96d3 |
| m37 | `lvt_bitrec.sv` | control | invert_condition | survived (proved equivalent) | 9cd96d3 |
| m38 | `lvt_bitrec_i2c.sv` | control | or_to_and | not run (decoder baseline fails) | 9cd96d3 |
| m39 | `lvt_bitrec_i2c.sv` | data | and_to_or | not run (decoder baseline fails) | 9cd96d3 |
| m40 | `lvt_bitrec_line.sv` | control | invert_condition | killed | 9cd96d3 |
| m41 | `lvt_bitrec_line.sv` | data | or_to_and | killed | 9cd96d3 |
| m42 | `lvt_dec_can.sv` | control | one_to_zero | killed | 399d124 |
| m43 | `lvt_dec_can.sv` | data | one_to_zero | killed | 399d124 |
| m44 | `lvt_dec_lin.sv` | control | eq_to_ne | killed | 399d124 |
| m45 | `lvt_dec_lin.sv` | data | index_down | killed | 399d124 |
| m46 | `lvt_dec_i2c.sv` | data | zero_to_one | killed | 399d124 |
| m47 | `lvt_dec_i2c.sv` | control | land_to_lor | killed (100 phases) | f6ee1f9 |
| m48 | `lvt_seq_slot_ctrl.sv` | control | eq_to_ne | killed | 9cd96d3 |
| m49 | `lvt_seq_slot_ctrl.sv` | data | one_to_zero | killed | 9cd96d3 |
| m50 | `lvt_seq_first.sv` | control | and_to_or | killed | 9cd96d3 |
| m51 | `lvt_seq_first.sv` | data | eq_to_ne | killed | 9cd96d3 |
| m52 | `lvt_seq_table.sv` | control | and_to_or | killed | 9cd96d3 |
| m53 | `lvt_seq_table.sv` | data | eq_to_ne | killed | 9cd96d3 |
| m54 | `lvt_regs.sv` | data | eq_to_ne | killed | 399d124 |
| m55 | `lvt_bitrec_nco.sv` | data | zero_to_one | killed | 9cd96d3 |
| m56 | `lvt_bitrec_time.sv` | data | minus1_to_minus0 | killed | 9cd96d3 |
| m57 | `lvt_bitrec_nco.sv` | data | zero_to_one | survived (proved equivalent) | 9cd96d3 |
| m58 | `lvt_bitrec_cand.sv` | data | and_to_or | survived (waived) | 9cd96d3 |
| m59 | `lvt_bitrec_nco.sv` | data | zero_to_one | survived (proved equivalent) | 9cd96d3 |
| m60 | `lvt_seq_count.sv` | data | lor_to_land | killed | 9cd96d3 |
| m61 | `lvt_seq_count.sv` | control | invert_condition | killed | 9cd96d3 |

Over the 61 rows: 40 killed, 3 proved equivalent (m37, m57, m59), 1 waived
(m58, besides m39 below), 15 line gone (m03, m04, m08, m09, m10, m18, m19,
m21, m22, m25, m28, m29, m34, m35, m36), and 2 not judged in this pass (m38,
m39), whose decoder baseline failed until the decoder testbench followed the
CAN frame-start rule. With the rows of
other units taken from the fourth pass, that is the state of the table, not
of one run. The fifth pass took 1,707 s of wall time, and its report gave
2,506 CPU seconds for 34 jobs (31 rows and three baselines), at a load
average of 11 to 21 on 8 cores.

The decoder baseline (`unit.sh dec large +phases=40 +transfers=300
+i2c_address_stops +lin_idle_markers`, seed 1) fails on the unmutated copy
with 20 mismatches. The first is a `CAN_SOF` lane and its frame start marker
expected at position 11 of the word at 24,050, where the decoder gives
nothing. The CAN decoder now takes a start of frame only from a dominant
decision that carries the frame-start flag of bit recovery, as the
specification's CAN fields section asks, but the CAN generator of the decoder
testbench still drives every CAN decision with that flag clear. The
testbench has to set it on the SOF decision before m38 and m39 can be judged
again.

m54 inverts the address decode of `LAST_INFO`, so every other address also
selects it. The register test stops at time 0 on the `unique case`
check of the read multiplexer. In a scratch copy of the mutant with that
`unique` removed, the testbench's own checks reported 1,039 failures:
`LAST_INFO` answered PSLVERR, and registers that come after it in the read
multiplexer, the self-test registers among them, read its value.

The fourth pass (commit 399d124) gave 43 killed, 1 proved equivalent (m37),
2 waived (m36, m39) and 8 line gone over the 54 rows then in the table. The
second pass (commit 644b82b) and the third (commit 9f9231b, with `proved.tsv`
in place and an empty ccache) gave the same result for rows m01 to m53,
except that they killed m29 while its line was there. The mutant share of a
clean-clone `make ci` on the commit that added the self-test gave 42 killed,
1 proved equivalent, 2 waived and 8 line gone, in 1,921 CPU seconds, before
m54 was drawn.

## Survivors and new tests

The first pass over the grown table (commit 17f511c) left nine rows alive.
Each got a test or a reason:

- m14 (`lvt_dec_i2c.sv`, `first` of a 7-bit address bit inverted). Ten decoder
  phases at seed 1 held no I2C phase. The row now runs 40 phases, which kill
  it.
- m31 (`lvt_cmp.sv`, the low bits of the high bound of a standard CAN
  identifier filled with 0). New tree test `can_range_bounds`: in-range and
  out-of-range comparators on standard identifiers equal to A or B.
- m46 and m47 (`lvt_dec_i2c.sv`, the abort flag of a STOP outside a transfer
  and after the RW bit of a 7-bit write). The decoder generator never stopped
  inside the address byte. Under `+i2c_address_stops` some transfers stop after
  0 to 7 address bits or after the RW bit, sometimes followed by a second STOP,
  and the expected abort follows the specification (open while an `I2C_ADDR`
  instance has started and not ended).
- m45 (`lvt_dec_lin.sv`, a lone LIN marker left in marker slot 1). Under
  `+lin_idle_markers` an idle marker, which LIN ignores, comes ahead of some
  break ends, so the break end arrives in slot 1. The specification puts
  markers in position order from marker 0, and the decoder's own
  `MarkerOrder_A` assertion stops the run.
- m50 (`lvt_seq_first.sv`, a timer taken as bound to every state). New
  sequencer case `directed_foreign_timer`: timer 0 bound to state 1, and
  state 0 with a timeout branch, a within and an after window on it, none of
  which may be taken.
- m36 (`lvt_bitrec_nco.sv`, reset value of `from_word_q`) is waived: the value
  is never read (reason in `waived.tsv`).
- m37 (`lvt_bitrec.sv`, `since_last_q` counted on bubbles). The register only
  feeds the `SpacedAcrossWords` assertion, so with assertions ignored the line
  has no load. `bash dv/mutants/prove.sh m37` runs `m37.eqy` on the committed
  RTL and the mutant, with the small build's parameters, the four bit recovery
  sub-units boxed and every net matched by name, and eqy proved the designs
  equivalent in 12 s. The row is listed in `proved.tsv`.
- m39 (`lvt_bitrec_i2c.sv`, SCL fall taken at every low sample) is waived. It
  is equivalent while the edge bitmap follows the levels, and a unit test
  could only show it with edges that the edge locator never gives. An eqy run
  on the sampler with edges derived from the levels failed in its base case,
  because eqy starts each partition from any state rather than from reset.

Rows m24, m10 and m19 were the survivors of the first draw. m24 is now killed
by the sequencer test (the waiver and its eqy file were removed), and the
lines of m10 and m19 are gone.

The fifth pass left four rows alive:

- m37 was proved again. `m37.eqy` now reads the split bit recovery sources
  and boxes all seven sub-units (`line`, `time`, `cand`, `nco`, `wide`,
  `spi`, `i2c`), and `bash dv/mutants/prove.sh m37` passed in 14 s.
- m57 (`lvt_bitrec_nco.sv`, `far_d` defaulting to 1) and m59
  (`lvt_bitrec_nco.sv`, `in_window` defaulting to 1) are proved equivalent.
  A first eqy run that matched every named net split the module into 4,336
  partitions and stalled on one of them. `m57.eqy` and `m59.eqy` now run
  `opt -full` on both designs and give every net an enumerated name
  (`rename -enumerate`), so that the partitions stay small, and
  `bash dv/mutants/prove.sh m57` and `m59` each passed in under a minute
  (101 partitions). A wrong match can only make such a proof fail.
- m58 (`lvt_bitrec_cand.sv`, `fall` taken at every low sample) is waived,
  in place of m36 whose line is gone. We read it as equivalent inside
  `lvt_bitrec`: the hard sync bits are read only through `first_hits` at
  sync edges, and in CAN mode `lvt_bitrec` drives the sync edges with
  `edge & ~level`, which is the unmutated `fall`, so the two designs agree
  at every position that is read. `hard_q` holds the same difference for
  one word and is read the same way. A scratch bit recovery test with a CAN
  fall one to four samples short of the idle threshold passed on the
  unmutated RTL and on the mutant, and was not kept. eqy cannot show this on
  the candidate stage, where `hard_q` differs, and it was not proved.

## Run in CI

`make ci` now lists the mutant rows after the suites. With `MUTANT_GATE=1`,
which `ci` and `mutants-ci` set, each baseline waits for the status of the
unit suite whose testbench its rows use, so a unit's rows start as soon as its
own suite has passed and never run when it fails. `make mutants-ci` runs only
that share with the suites it needs. The report prints the CPU time of the
selected rows and baselines. `make mutants-ci JOBS=2 MUTANT="m42 m43"` ran
the CAN suite (8 of 8 passed), then the baseline and both rows (killed), in
67 s. `make mutants-ci JOBS=2 MUTANT="m11 m12 m26 m29 m30 m54"` ran the
register suite (21,000 checks passed over both builds), then the baseline and
the six register rows (five killed, m29 line gone), in 166 s of wall time,
with 171 CPU seconds in the baseline and rows.

| run | jobs | wall | CPU (user + system) |
| --- | --- | --- | --- |
| `make mutants`, bit recovery and sequencer rows, commit 9cd96d3 | 2 | 1,707 s | 2,506 s |
| `make mutants`, whole table, commit 399d124 | 2 | 1,032 s | 2,020 s |
| `make mutants`, whole table, commit 9f9231b, empty ccache | 2 | 1,172 s | 1,957 s |
| `make mutants`, whole table, commit 644b82b | 2 | 1,201 s | 1,319 s |
| `make mutants`, first pass, commit 17f511c | 2 | 1,838 s | 1,902 s |

- The runs on 9f9231b, 644b82b and 17f511c shared the machine with other
  work at a load average of 15 to 20 on 8 cores, so the two jobs did not
  always get two cores. During the run on 399d124 the load average read 5 to
  8.
- The run on 9f9231b started from an empty ccache, as in a fresh clone. The
  run on 399d124 had only the register testbench in its ccache, from the
  `mutants-ci` run before it. In the other two the ccache held the unmutated
  unit builds from earlier runs.
- The share was not run at the default job count (`nproc`, 8 here), because
  runs on this machine are held to two jobs. Its longest chain is one fresh
  unit compile for the baseline and one row (about 150 s each for the bit
  recovery and sequencer testbenches), so we expect roughly 5 minutes there.
- A whole `make ci` with two jobs was not run. From an empty ccache the
  mutant share adds about 1,960 s of CPU to it, which is about 16 minutes of
  wall time on two free cores.

## Decoder and register rows after the CAN frame-start and SJW changes

The decoder unit testbench now sets the frame-start flag of bit recovery on
every CAN start of frame, and the register testbench refuses ``T - SJW`` only
below 5. Both changed the stimulus that the decoder and register rows see, so
those rows were run again (`make mutants JOBS=5 MUTANT="m05 m06 m13 m14 m15
m16 m17 m44 m45 m46 m47 m11 m12 m26 m29 m30 m54"`, and m38 and m39 apart).
Every row was killed again, m29 stays gone, and m39 stays waived, except m47
(`lvt_dec_i2c.sv`, the abort flag of a STOP after the R/W bit of a 7-bit
write address). With the new CAN flag draws the 40 phases of its test no
longer hold that STOP, so the row now runs the testbench's own 100 phases,
which kill it.

