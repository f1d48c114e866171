set top $::env(LVT_TOP)
set filelist $::env(LVT_FILELIST)
set work $::env(LVT_WORK)
set overrides {}
if {[info exists ::env(LVT_PARAMS)]} {
  foreach param $::env(LVT_PARAMS) { lappend overrides -G $param }
}
set period_ps 15625

set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
# Dont-use list of the platform
set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

# Units kept as their own level
set units {
  lvt_top lvt_front lvt_slot lvt_bitrec lvt_dec_sync lvt_dec_async lvt_fe_reg
  lvt_tree lvt_seq lvt_stamp lvt_regs lvt_bist lvt_rst_sync
}
file mkdir $work

# READ
yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions \
  --unroll-limit=1000000 -f $filelist --top $top {*}$overrides
# Initial values are dropped, as the stock flow does. The RTL relies on none.
yosys setattr -unset init
yosys hierarchy -check -top $top

# HIERARCHY
# Slang gives every instance its own module, so each unit instance is kept by name.
foreach module [split [string trim [yosys tee -q -s result.string select -list-mod *]] "\n"] {
  set module [string trim $module]
  set base [lindex [split $module \$] 0]
  if {$module ne $top && [lsearch -exact $units $base] >= 0} {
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
# Resource sharing is left out. It runs for tens of minutes on the tree comparators, and
# every operator of a word's lanes works in the same clock anyway.
yosys opt

# MEMORIES
# The front end turns constant case tables into ROM cells. They are mapped to logic
# first, so any memory left was inferred from an array.
yosys memory -nomap -norom
yosys opt_clean
regexp {\d+} [yosys tee -q -s result.string select -count t:\$mem_v2 r:WR_PORTS=0 %i] tables
yosys log "constant tables: $tables"
yosys memory_map t:\$mem_v2 r:WR_PORTS=0 %i
yosys opt_clean
regexp {\d+} [yosys tee -q -s result.string select -count t:\$mem t:\$mem_v2] memories
yosys log "inferred memories: $memories"
yosys select -assert-none t:\$mem t:\$mem_v2

# GENERIC MAPPING
# Same adder structure as the stock flow.
yosys synth -top $top -run fine:check -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v -noabc
yosys opt -purge
yosys rename -wire

# CELL MAPPING
# ABC driver and load of the stock flow
set constraints [open $work/abc.constr w]
puts $constraints "set_driving_cell sg13g2_buf_4"
puts $constraints "set_load 6.0"
close $constraints

yosys dfflibmap -liberty $liberty {*}$dont_use
yosys opt
yosys setundef -zero
# The default delay script with buffering and sizing. The stock flow's speed script takes
# about ten minutes for one bitrec alone. ABC's goal is 80% of the period: the 10% kept
# for wires, and 10% more because ABC times no flop clock-to-output or setup and comes
# out 0.65 to 0.78 ns under OpenSTA on the same netlist of lvt_bitrec.
yosys abc -liberty $liberty {*}$dont_use -constr $work/abc.constr -D [expr {$period_ps * 8 / 10}]
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys insbuf -buf sg13g2_buf_1 A X

# REPORTS
yosys read_liberty -lib -ignore_miss_func $liberty
yosys tee -q -o $work/check.txt check -mapped
yosys tee -q -o $work/stat.json stat -json -liberty $liberty
yosys tee -q -o $work/stat.txt stat -liberty $liberty
yosys write_verilog -noattr -noexpr -nohex -nodec $work/netlist.v
