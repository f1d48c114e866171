[gold]
read_slang -D SYNTHESIS --ignore-assertions -I gold/rtl gold/rtl/lvt_pkg.sv gold/rtl/lvt_bitrec_i2c.sv gold/dv/mutants/m39_lines.sv --top m39_lines
prep -flatten -top m39_lines
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --ignore-assertions -I gate/rtl gate/rtl/lvt_pkg.sv gate/rtl/lvt_bitrec_i2c.sv gate/dv/mutants/m39_lines.sv --top m39_lines
prep -flatten -top m39_lines
memory_map
opt_clean

[match *]
nodefault
gold-nomatch *last_q*
gold-nomatch *state_q*
gold-match *_q
gold-match *_o
gold-match *_i

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
