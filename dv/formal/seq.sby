# lvt_seq: one state at a time (as far as the ports show it), no trigger while disarmed, done
# or in holdoff, the result two clocks after its fire maps, and the re-arm in the word of the
# time holdoff's expiry sample.
# SPC 4, one slot, 2 states, 1 counter, 1 timer, 2 conditions, no self-test session.
# Configuration legal and stable between commits; timer and holdoff lengths SPC to 3 SPC,
# counter limits and holdoff events 1 to 3. Fire maps, sources and tags are free, apart from
# the epoch rules in the harness (current or previous epoch, in order).
[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --unroll-limit=1000000 --top lvt_seq_fv lvt_pkg.sv lvt_regs_pkg.sv lvt_bist_pkg.sv lvt_seq_pkg.sv lvt_seq_table.sv lvt_seq_first.sv lvt_seq_count.sv lvt_seq_observe.sv lvt_seq_slot_ctrl.sv lvt_seq.sv lvt_seq_props.sv lvt_seq_fv.sv
prep -top lvt_seq_fv

[files]
../../rtl/lvt_pkg.sv
../../rtl/lvt_regs_pkg.sv
../../rtl/lvt_bist_pkg.sv
../../rtl/lvt_seq_pkg.sv
../../rtl/lvt_assert.svh
../../rtl/lvt_seq_table.sv
../../rtl/lvt_seq_first.sv
../../rtl/lvt_seq_count.sv
../../rtl/lvt_seq_observe.sv
../../rtl/lvt_seq_slot_ctrl.sv
../../rtl/lvt_seq.sv
lvt_seq_props.sv
lvt_seq_fv.sv
