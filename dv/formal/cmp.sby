# lvt_cmp: every completed instance of the selected field gives exactly one event when it
# matches and none when it does not, at most one per instance in any case, each on a lane of
# that instance and with its level.
# SPC 4, 2 lanes. One plain field per run (not CAN_ID or I2C_ADDR, no error or marker id).
# The slot is idle until its first restart and enabled after it, with no restart in the
# first two clocks. Restarts and markers are free. Lanes form whole instances of up to 4 bits
# in position order (the lanes_ok rules of the property module).
[tasks]
bmc

[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top lvt_cmp_fv lvt_pkg.sv lvt_cmp.sv lvt_cmp_props.sv lvt_cmp_fv.sv
prep -top lvt_cmp_fv

[files]
../../rtl/lvt_pkg.sv
../../rtl/lvt_assert.svh
../../rtl/lvt_cmp.sv
lvt_cmp_props.sv
lvt_cmp_fv.sv
