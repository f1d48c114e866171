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

Every row ran in one `make ci` on commit 9a873c2, through `.ci/run` on a
clean clone with 8 jobs, and the table is the report that it printed. The
line is the one that the lookup found, or the recorded line where the text is
gone. Later commits changed no RTL and no unit testbench.

| id | unit | file and line | class | operator | result |
| --- | --- | --- | --- | --- | --- |
| m01 | front | `rtl/lvt_qualifier.sv:347` | control | or_to_and | killed |
| m02 | front | `rtl/lvt_qualifier.sv:278` | control | invert_condition | killed |
| m03 | bitrec | `rtl/lvt_bitrec_nco.sv:435` | data | one_to_zero | line gone |
| m04 | bitrec | `rtl/lvt_bitrec_nco.sv:470` | data | one_to_zero | line gone |
| m05 | decoders | `rtl/lvt_dec_sync.sv:121` | control | invert_condition | killed |
| m06 | decoders | `rtl/lvt_dec_sync.sv:128` | control | invert_condition | killed |
| m07 | tree | `rtl/lvt_cmp.sv:209` | control | invert_condition | killed |
| m08 | tree | `rtl/lvt_cmp.sv:153` | data | and_to_or | line gone |
| m09 | seq | `rtl/lvt_seq.sv:455` | control | zero_to_one | line gone |
| m10 | seq | `rtl/lvt_seq.sv:483` | data | lor_to_land | line gone |
| m11 | stamp_regs | `rtl/lvt_regs_check.sv:61` | data | zero_to_one | killed |
| m12 | stamp_regs | `rtl/lvt_regs_check.sv:208` | control | invert_condition | killed |
| m13 | decoders | `rtl/lvt_dec_lin.sv:129` | control | eq_to_ne | killed |
| m14 | decoders | `rtl/lvt_dec_i2c.sv:162` | data | eq_to_ne | killed |
| m15 | decoders | `rtl/lvt_dec_lin.sv:127` | control | one_to_zero | killed |
| m16 | decoders | `rtl/lvt_dec_lin.sv:175` | control | invert_condition | killed |
| m17 | decoders | `rtl/lvt_dec_lin.sv:85` | control | invert_condition | killed |
| m18 | tree | `rtl/lvt_cmp.sv:208` | control | lor_to_land | line gone |
| m19 | bitrec | `rtl/lvt_bitrec_nco.sv:563` | data | zero_to_one | line gone |
| m20 | tree | `rtl/lvt_cmp.sv:99` | control | land_to_lor | killed |
| m21 | bitrec | `rtl/lvt_bitrec_nco.sv:132` | data | and_to_or | line gone |
| m22 | bitrec | `rtl/lvt_bitrec_nco.sv:117` | data | and_to_or | line gone |
| m23 | bitrec | `rtl/lvt_bitrec_ctrl.sv:152` | control | invert_condition | killed |
| m24 | seq | `rtl/lvt_seq.sv:300` | data | zero_to_one | killed |
| m25 | bitrec | `rtl/lvt_bitrec.sv:53` | control | land_to_lor | line gone |
| m26 | stamp_regs | `rtl/lvt_regs.sv:235` | data | one_to_zero | killed |
| m27 | tree | `rtl/lvt_cmp.sv:93` | data | lor_to_land | killed |
| m28 | tree | `rtl/lvt_cond.sv:65` | data | land_to_lor | line gone |
| m29 | stamp_regs | `rtl/lvt_regs.sv:303` | data | zero_to_one | line gone |
| m30 | stamp_regs | `rtl/lvt_regs_cfg.sv:61` | data | zero_to_one | killed |
| m31 | tree | `rtl/lvt_cmp.sv:139` | control | one_to_zero | killed |
| m32 | tree | `rtl/lvt_cmp.sv:111` | data | eq_to_ne | killed |
| m33 | tree | `rtl/lvt_cond.sv:90` | data | zero_to_one | killed |
| m34 | seq | `rtl/lvt_seq.sv:321` | control | eq_to_ne | line gone |
| m35 | seq | `rtl/lvt_seq.sv:667` | data | zero_to_one | line gone |
| m36 | bitrec | `rtl/lvt_bitrec_nco.sv:844` | data | zero_to_one | line gone |
| m37 | bitrec | `rtl/lvt_bitrec.sv:275` | control | invert_condition | survived (proved equivalent) |
| m38 | bitrec | `rtl/lvt_bitrec_i2c.sv:82` | control | or_to_and | killed |
| m39 | bitrec | `rtl/lvt_bitrec_i2c.sv:55` | data | and_to_or | survived (waived) |
| m40 | bitrec | `rtl/lvt_bitrec_line.sv:122` | control | invert_condition | killed |
| m41 | bitrec | `rtl/lvt_bitrec_line.sv:104` | data | or_to_and | killed |
| m42 | decoders | `rtl/lvt_dec_can.sv:81` | control | one_to_zero | killed |
| m43 | decoders | `rtl/lvt_dec_can.sv:239` | data | one_to_zero | killed |
| m44 | decoders | `rtl/lvt_dec_lin.sv:133` | control | eq_to_ne | killed |
| m45 | decoders | `rtl/lvt_dec_lin.sv:213` | data | index_down | killed |
| m46 | decoders | `rtl/lvt_dec_i2c.sv:123` | data | zero_to_one | killed |
| m47 | decoders | `rtl/lvt_dec_i2c.sv:120` | control | land_to_lor | killed |
| m48 | seq | `rtl/lvt_seq_slot_ctrl.sv:32` | control | eq_to_ne | killed |
| m49 | seq | `rtl/lvt_seq_slot_ctrl.sv:47` | data | one_to_zero | killed |
| m50 | seq | `rtl/lvt_seq_first.sv:88` | control | and_to_or | killed |
| m51 | seq | `rtl/lvt_seq_first.sv:84` | data | eq_to_ne | killed |
| m52 | seq | `rtl/lvt_seq_table.sv:174` | control | and_to_or | killed |
| m53 | seq | `rtl/lvt_seq_table.sv:91` | data | eq_to_ne | killed |
| m54 | stamp_regs | `rtl/lvt_regs.sv:217` | data | eq_to_ne | killed |
| m55 | bitrec | `rtl/lvt_bitrec_nco.sv:481` | data | zero_to_one | killed |
| m56 | bitrec | `rtl/lvt_bitrec_time.sv:48` | data | minus1_to_minus0 | killed |
| m57 | bitrec | `rtl/lvt_bitrec_nco.sv:407` | data | zero_to_one | survived (proved equivalent) |
| m58 | bitrec | `rtl/lvt_bitrec_cand.sv:73` | data | and_to_or | survived (waived) |
| m59 | bitrec | `rtl/lvt_bitrec_nco.sv:193` | data | zero_to_one | survived (proved equivalent) |
| m60 | seq | `rtl/lvt_seq_count.sv:220` | data | lor_to_land | killed |
| m61 | seq | `rtl/lvt_seq_count.sv:317` | control | invert_condition | killed |

Over the 61 rows: 41 killed, 3 proved equivalent (m37, m57, m59), 2 waived
(m39 and m58, reasons in `waived.tsv`), 15 line gone (m03, m04, m08, m09,
m10, m18, m19, m21, m22, m25, m28, m29, m34, m35, m36) and none survived or
unjudged. The 69 mutant jobs (rows and baselines) took 1,999 s of CPU.
