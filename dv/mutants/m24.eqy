[gold]
read_slang -D SYNTHESIS --ignore-assertions --unroll-limit=1000000 -I gold/rtl gold/rtl/lvt_pkg.sv gold/rtl/lvt_seq_slot_ctrl.sv gold/rtl/lvt_seq_table.sv gold/rtl/lvt_seq_first.sv gold/rtl/lvt_seq.sv --top lvt_seq -G NUM_SLOTS=2 -G SPC=8 -G NUM_STATES=4 -G NUM_COUNTERS=2 -G NUM_TIMERS=1 -G NUM_CONDITIONS=4
prep -flatten -top lvt_seq
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --ignore-assertions --unroll-limit=1000000 -I gate/rtl gate/rtl/lvt_pkg.sv gate/rtl/lvt_seq_slot_ctrl.sv gate/rtl/lvt_seq_table.sv gate/rtl/lvt_seq_first.sv gate/rtl/lvt_seq.sv --top lvt_seq -G NUM_SLOTS=2 -G SPC=8 -G NUM_STATES=4 -G NUM_COUNTERS=2 -G NUM_TIMERS=1 -G NUM_CONDITIONS=4
prep -flatten -top lvt_seq
memory_map
opt_clean

[match *]
nodefault
gold-match *_q
gold-match *_o
gold-match *_i

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
