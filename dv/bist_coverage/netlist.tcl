set work $::env(LVT_WORK)
set top lvt_cov_tree_seq
file mkdir $work

# READ
yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions \
  --unroll-limit=1000000 -f rtl/large.f dv/bist_coverage/lvt_cov_tree_seq.sv --top $top
yosys setattr -unset init
yosys hierarchy -check -top $top

# Tree and sequencer stay modules of their own until every cell is mapped, so that
# the flattened cell names start with u_tree. or u_seq. and the fault list can be
# cut to the two units.
foreach module [split [string trim [yosys tee -q -s result.string select -list-mod *]] "\n"] {
  set module [string trim $module]
  set base [lindex [split $module \$] 0]
  if {$module ne $top && ($base eq "lvt_tree" || $base eq "lvt_seq")} {
    yosys setattr -mod -set keep_hierarchy 1 $module
  }
}
yosys proc
yosys flatten
yosys opt_expr
yosys opt_clean
yosys opt -nodffe -nosdff
yosys fsm
yosys opt
yosys wreduce
yosys peepopt
yosys opt_clean
yosys alumacc
yosys opt
yosys memory -nomap -norom
yosys opt_clean
yosys memory_map
yosys opt_clean
yosys select -assert-none t:\$mem t:\$mem_v2

# GENERIC GATES
yosys synth -top $top -run fine:check -noabc
yosys opt -purge

# Every flip-flop becomes a plain one or one with an active-low reset, because
# those are the sequential cells of the kyupy library below. Enables and
# synchronous resets turn into gates in front of D.
yosys dfflegalize -cell {$_DFF_P_} x -cell {$_DFF_PN0_} x -cell {$_DFF_PN1_} x
yosys setundef -zero

# The gates stay as Yosys maps them. ABC's resynthesis of the sequencer alone ran for
# more than a quarter of an hour without finishing. Constants are folded without opt_dff,
# which would fold the enables back into the flip-flops.
yosys techmap
yosys opt_expr -full
yosys opt_merge
yosys opt_clean -purge
yosys setattr -mod -unset keep_hierarchy
yosys flatten
yosys setundef -zero
yosys opt_expr -full
yosys opt_merge
yosys opt_clean -purge
yosys splitnets -ports
yosys opt_clean -purge
set gates {$_AND_ $_NAND_ $_OR_ $_NOR_ $_XOR_ $_XNOR_ $_ANDNOT_ $_ORNOT_ $_MUX_ $_NOT_ $_BUF_
  $_DFF_P_ $_DFF_PN0_ $_DFF_PN1_}
set others {t:*}
foreach gate $gates { lappend others t:$gate %d }
yosys select -assert-none {*}$others

# REPORTS
yosys tee -q -o $work/stat.txt stat
yosys write_verilog -noattr -noexpr -nohex -nodec -norename $work/netlist.v
