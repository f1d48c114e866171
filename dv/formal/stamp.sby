# lvt_stamp: one record per accepted trigger, one clock later, with the timestamp counted from the tags,
# and a re-arm dropped by every flush that drops the record of its word.
# Small build's SPC. No configuration to cut. Results sit on valid words at positions inside
# the word, as the sequencer drives them.
[tasks]
pdr

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top lvt_stamp_fv lvt_pkg.sv lvt_stamp.sv lvt_stamp_props.sv lvt_stamp_fv.sv
prep -top lvt_stamp_fv

[files]
../../rtl/lvt_pkg.sv
../../rtl/lvt_assert.svh
../../rtl/lvt_stamp.sv
lvt_stamp_props.sv
lvt_stamp_fv.sv
