# Mutant results

The table was run on commit 87c1a6e with `JOBS=4 bash dv/mutants/run.sh`. Every baseline passed on the unmutated copy.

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

## Follow-up

- m19 is killed by `reset_idle` in `dv/unit/bitrec`, which starts from reset with epoch 0 and checks that an idle line gives no decision. The row's test now lists it.
- m10 is killed by `directed_passed_timeout` in `dv/unit/seq` on the drawn commit (a timeout branch on timer 0 behind an after-window on timer 1 must never fire). The sequencer was rewritten after the draw, so the row's line is gone at the current commit and `run.sh` reports it so. A replacement row has not been drawn yet.
- The whole table has not been run again on the current commit.
