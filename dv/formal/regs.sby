# lvt_regs: APB handshake, reserved bits, unmapped addresses, no transfer in reset, and the
# active set changing only in the clock after a commit, copied from the shadows.
# One slot, 2 states, 1 counter, 1 timer, 2 conditions, 4 channels. The APB master keeps the
# protocol, a session commits or ends only while busy and out of reset, the status and
# signature inputs are free, and the reset may be asserted in any clock.
# prove: the properties that k-induction closes. shadow: with the shadow model, the ID and the
# reserved bits, which need the register contents, bounded.
[tasks]
prove
shadow

[options]
prove: mode prove
prove: depth 3
shadow: mode bmc
shadow: depth 7

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top lvt_regs_fv lvt_pkg.sv lvt_regs_pkg.sv lvt_regs_check.sv lvt_regs_cfg.sv lvt_regs.sv lvt_regs_props.sv lvt_regs_fv.sv
shadow: read_slang -D SYNTHESIS -D FORMAL -D LVT_FV_SHADOW --top lvt_regs_fv lvt_pkg.sv lvt_regs_pkg.sv lvt_regs_check.sv lvt_regs_cfg.sv lvt_regs.sv lvt_regs_props.sv lvt_regs_fv.sv
prep -top lvt_regs_fv

[files]
../../rtl/lvt_pkg.sv
../../rtl/lvt_regs_pkg.sv
../../rtl/lvt_assert.svh
../../rtl/lvt_regs_check.sv
../../rtl/lvt_regs_cfg.sv
../../rtl/lvt_regs.sv
lvt_regs_props.sv
lvt_regs_fv.sv
