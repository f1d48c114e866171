# Mutant results

Every row of `mutants.tsv` is a one-line fault with the test that must catch
it. `make mutants` runs the table and `make ci` runs it after the tests, in
the same job budget. The tests of a row and its baseline run on a copy of the
committed tree under `build/mutants`, never on `rtl/`.

- Each distinct test first runs once on an unmutated copy (the baseline). A
  row whose baseline fails is not judged.
- The row's old text is looked up in the copy, and the match nearest to the
  recorded line is replaced by the new text. Both builds must still parse with
  slang.
- The C++ of every Verilator build in a copy is compiled at -O0, and the
  builds share a ccache in `build/ccache`, so a copy recompiles only the files
  that its change touches.
- Each test runs with a time limit of 1800 s (`TIME_LIMIT`). The baseline of
  `dv/unit/dec/run.sh` ran past 600 s on a loaded machine, most of it in the
  constraint solver that `randomize()` calls.

| result | meaning | CI |
| --- | --- | --- |
| killed | the test fails on the copy | passes |
| survived (waived) | listed in `waived.tsv` with its reason, at most two rows | passes |
| line gone | the old text is no longer in the file | listed and counted, does not fail |
| survived | the test passes on the copy | fails |
| build error, time-out, not run | the row could not be judged | fails |

A row that no longer builds or whose line is gone leaves the table by hand,
and a replacement is drawn as below.

## Drawing rows

`draw.sh` reads the unit sources at `HEAD`, so the files it draws from must be
committed. It never changes an existing row, and new rows take the next free
ids.

- `bash dv/mutants/draw.sh` tops the table up to `CONTROL` control rows and
  `DATA` data rows (15 each) across all units.
- `bash dv/mutants/draw.sh rtl/lvt_seq.sv` draws only from the named files.
  Without counts it adds the rows that the table lacks of each class, so after
  the row of a gone line is deleted it draws one replacement of the same
  class from the sequencer.
- `ADD_CONTROL=1 ADD_DATA=1 bash dv/mutants/draw.sh rtl/lvt_dec_can.sv` adds
  the given number of rows from the named files, for example for a new unit.

A new row's test is its unit's default. When that script does not compile the
file, the row takes a unit script under `dv/unit` that names it, and failing
that the top-level list in `top.list`. After a draw, the new rows are
committed before they are run.

## Run on the drawn commit

The first run was on commit 87c1a6e, with each row's test running both builds. Every baseline passed on the unmutated copy.

| id | unit | result | test |
| --- | --- | --- | --- |
| m01 | front | killed | `dv/unit/front/run.sh` |
| m02 | front | killed | `dv/unit/front/run.sh` |
| m03 | bitrec | killed | `dv/unit/bitrec/run.sh` |
| m04 | bitrec | killed | `dv/unit/bitrec/run.sh` |
| m05 | decoders | killed | `dv/unit/dec/run.sh` |
| m06 | decoders | killed | `dv/unit/dec/run.sh` |
| m07 | tree | killed | `dv/unit/tree/run.sh` |
| m08 | tree | killed | `dv/unit/tree/run.sh` |
| m09 | seq | killed | `dv/unit/seq/run.sh` |
| m10 | seq | survived, then killed by the new `directed_passed_timeout` on the drawn commit; line gone after the sequencer rewrite | `dv/unit/seq/run.sh` |
| m11 | stamp_regs | killed | `dv/unit/regs/run.sh` |
| m12 | stamp_regs | killed | `dv/unit/regs/run.sh` |
| m13 | decoders | killed | `dv/unit/dec/run.sh` |
| m14 | decoders | killed | `dv/unit/dec/run.sh` |
| m15 | decoders | killed | `dv/unit/dec/run.sh` |
| m16 | decoders | killed | `dv/unit/dec/run.sh` |
| m17 | decoders | killed | `dv/unit/dec/run.sh` |
| m18 | tree | killed | `dv/unit/tree/run.sh` |
| m19 | bitrec | survived, then killed by the new `reset_idle` | `dv/unit/bitrec/run.sh` |
| m20 | tree | killed | `dv/unit/tree/run.sh` |
| m21 | bitrec | killed | `dv/unit/bitrec/run.sh` |
| m22 | bitrec | killed | `dv/unit/bitrec/run.sh` |
| m23 | bitrec | killed | `dv/unit/bitrec/run.sh` |
| m24 | seq | survived (waived) | `dv/unit/seq/run.sh` |
| m25 | bitrec | killed | `dv/unit/bitrec/run.sh` |
| m26 | stamp_regs | killed | `dv/unit/regs/run.sh` |
| m27 | tree | killed | `dv/unit/tree/run.sh` |
| m28 | tree | killed | `dv/unit/tree/run.sh` |
| m29 | stamp_regs | killed | `dv/unit/regs/run.sh` |
| m30 | stamp_regs | killed | `dv/unit/regs/run.sh` |

27 killed, 3 survived (one waived), 0 other.

## Survivors

- m10 (`lvt_seq.sv`, `timer_passed_d` with `&&`). The passed flag never sets, so after a timer's deadline word `timer_here_q` stays high with `timer_pos_q` at 0. Within and after windows come out the same as before, but `timer_timeout` is asserted again at position 0 of every later word. The sequencer testbench never reaches a state where the timeout was not taken in its own word. Two cases show the bug: a timeout branch on timer 0 qualified by "after timer 1" (large build), which must never fire once timer 0 has passed, and a deadline that falls after the overrun point of an overrun word. A directed test of either case belongs in `dv/unit/seq`.
- m19 (`lvt_bitrec_nco.sv`, `run_q` reset to 1). Bitrec leaves reset in the search mode with no bits left instead of hunting. Every test in `dv/unit/bitrec` commits a configuration before traffic, and after a mid-run reset the epoch is no longer 0, so a restart always clears `run_q` before it can show. Reset must leave the slot hunting, so the missing test is reset followed by enabled UART words on an idle line with epoch 0, which must give no decision. A throwaway probe of that case gave 16 decisions in 40 words with m19 and none without it. At the top level the slot stays disabled until the first commit, so the fault is not visible there.
- m24 (`lvt_seq.sv`, `loop_src_timer` default 1) is equivalent and waived in `waived.tsv`. We ran `m24.eqy` in a folder holding `gold/rtl` (rtl at the commit) and `gate/rtl` (the same with m24 applied), and its `trig_source_o` and `trig_field_o` partitions were proved by k-induction. The file sets the small build, and the same proof passed with the large build's parameters. No other register reads `loop_src_timer`.

## Run in CI

The table has not yet been run to the end on the current commit.

- `make mutants MUTANT=m30` on its own: baseline passed, m30 killed, with
  `BUILDS=large bash dv/unit/regs/run.sh`.
- In a `make ci` run that was stopped after 24 minutes, the tree baseline
  (`BUILDS=large`) passed, and the decoder baseline ran into the time limit,
  then 600 s, so rows m05, m06 and m13 to m17 were not judged. The other
  rows had not started.

The tree and register rows now run only the large build. Their kills with
one build have not been confirmed.
