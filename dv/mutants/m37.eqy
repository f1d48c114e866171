[gold]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module lvt_bitrec_line --blackboxed-module lvt_bitrec_time --blackboxed-module lvt_bitrec_cand --blackboxed-module lvt_bitrec_nco --blackboxed-module lvt_bitrec_wide --blackboxed-module lvt_bitrec_spi --blackboxed-module lvt_bitrec_i2c -I gold/rtl gold/rtl/lvt_pkg.sv gold/rtl/lvt_bitrec_pkg.sv gold/rtl/lvt_bitrec_line.sv gold/rtl/lvt_bitrec_time.sv gold/rtl/lvt_bitrec_cand.sv gold/rtl/lvt_bitrec_nco.sv gold/rtl/lvt_bitrec_wide.sv gold/rtl/lvt_bitrec_spi.sv gold/rtl/lvt_bitrec_i2c.sv gold/rtl/lvt_bitrec_ctrl.sv gold/rtl/lvt_bitrec.sv --top lvt_bitrec -G SPC=8 -G DECISION_LANES=2
prep -flatten -top lvt_bitrec
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module lvt_bitrec_line --blackboxed-module lvt_bitrec_time --blackboxed-module lvt_bitrec_cand --blackboxed-module lvt_bitrec_nco --blackboxed-module lvt_bitrec_wide --blackboxed-module lvt_bitrec_spi --blackboxed-module lvt_bitrec_i2c -I gate/rtl gate/rtl/lvt_pkg.sv gate/rtl/lvt_bitrec_pkg.sv gate/rtl/lvt_bitrec_line.sv gate/rtl/lvt_bitrec_time.sv gate/rtl/lvt_bitrec_cand.sv gate/rtl/lvt_bitrec_nco.sv gate/rtl/lvt_bitrec_wide.sv gate/rtl/lvt_bitrec_spi.sv gate/rtl/lvt_bitrec_i2c.sv gate/rtl/lvt_bitrec_ctrl.sv gate/rtl/lvt_bitrec.sv --top lvt_bitrec -G SPC=8 -G DECISION_LANES=2
prep -flatten -top lvt_bitrec
memory_map
opt_clean

[match *]
gold-match *

[strategy sat]
use sat
depth 2
