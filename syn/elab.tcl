set build $::env(LVT_BUILD)
set top lvt_top_$build
set filelist rtl/$build.f
if {[info exists ::env(LVT_FILELIST)]} {
  set filelist $::env(LVT_FILELIST)
}
set work build/elab-$build
if {[info exists ::env(LVT_WORK)]} {
  set work $::env(LVT_WORK)
}
file mkdir $work

proc read_lines {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return [split $text "\n"]
}

# ELABORATE
# Position loops nested over states, branches and samples pass the default unroll limit.
yosys read_slang -D SYNTHESIS --unroll-limit=1000000 -f $filelist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# A latch, loop or driver fault is only a warning in synthesis, so count them here.
yosys tee -q -o $work/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
set latches 0
foreach line [read_lines $work/latches.txt] {
  if {[string match "*\$*latch*" $line] || [string match "*\$sr*" $line]} {
    incr latches
  }
}

yosys tee -q -o $work/check.txt check
set loops 0
set multiple 0
set undriven 0
foreach line [read_lines $work/check.txt] {
  if {[string match "*found logic loop*" $line]} { incr loops }
  if {[string match "*multiple conflicting drivers*" $line]} { incr multiple }
  if {[string match "*is used but has no driver*" $line]} { incr undriven }
}

# The slang front end ties an undriven variable to x through a buffer.
yosys write_rtlil $work/design.il
set in_buf 0
foreach line [read_lines $work/design.il] {
  set line [string trim $line]
  if {[string match "cell \$buf *" $line]} { set in_buf 1 }
  if {$line eq "end"} { set in_buf 0 }
  if {$in_buf && [regexp {^connect \\A .*[0-9]+'[01]*x} $line]} { incr undriven }
}

set findings [expr {$latches + $loops + $multiple + $undriven}]
if {$findings > 0} {
  puts "elab $build: FAIL ($latches latches, $loops loops, $multiple multiply driven, $undriven undriven)"
  exit 1
}
puts "elab $build: ok (no latch, loop, multiply driven or undriven net)"
