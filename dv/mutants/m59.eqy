[gold]
read_slang -D SYNTHESIS --ignore-assertions -I gold/rtl gold/rtl/lvt_pkg.sv gold/rtl/lvt_bitrec_pkg.sv gold/rtl/lvt_bitrec_nco.sv --top lvt_bitrec_nco -G SPC=8 -G DECISION_LANES=2
prep -flatten -top lvt_bitrec_nco
opt -full
memory_map
opt_clean -purge
rename -enumerate

[gate]
read_slang -D SYNTHESIS --ignore-assertions -I gate/rtl gate/rtl/lvt_pkg.sv gate/rtl/lvt_bitrec_pkg.sv gate/rtl/lvt_bitrec_nco.sv --top lvt_bitrec_nco -G SPC=8 -G DECISION_LANES=2
prep -flatten -top lvt_bitrec_nco
opt -full
memory_map
opt_clean -purge
rename -enumerate

[match *]
gold-match *

[strategy sat]
use sat
depth 1
