rtl/lvt_pkg.sv
rtl/lvt_regs_pkg.sv
rtl/lvt_bist_pkg.sv
rtl/lvt_bitrec_pkg.sv
rtl/lvt_bist_det_pkg.sv
+incdir+rtl
rtl/lvt_rst_sync.sv
rtl/lvt_glitch.sv
rtl/lvt_front_scan.sv
rtl/lvt_qualifier.sv
rtl/lvt_front.sv
rtl/lvt_bitrec_line.sv
rtl/lvt_bitrec_time.sv
rtl/lvt_bitrec_cand.sv
rtl/lvt_bitrec_nco.sv
rtl/lvt_bitrec_wide.sv
rtl/lvt_bitrec_spi.sv
rtl/lvt_bitrec_i2c.sv
rtl/lvt_bitrec_ctrl.sv
rtl/lvt_bitrec.sv
rtl/lvt_dec_i2c.sv
rtl/lvt_dec_sync.sv
rtl/lvt_dec_uart.sv
rtl/lvt_dec_lin.sv
rtl/lvt_dec_can.sv
rtl/lvt_dec_async.sv
rtl/lvt_fe_reg.sv
rtl/lvt_slot_ctrl.sv
rtl/lvt_slot.sv
rtl/lvt_cmp.sv
rtl/lvt_cond.sv
rtl/lvt_tree.sv
rtl/lvt_seq_pkg.sv
rtl/lvt_seq_table.sv
rtl/lvt_seq_first.sv
rtl/lvt_seq_count.sv
rtl/lvt_seq_observe.sv
rtl/lvt_seq_slot_ctrl.sv
rtl/lvt_seq.sv
rtl/lvt_stamp.sv
rtl/lvt_bist_line.sv
rtl/lvt_bist_field.sv
rtl/lvt_bist_load.sv
rtl/lvt_bist_record.sv
rtl/lvt_bist.sv
rtl/lvt_regs_check.sv
rtl/lvt_regs_cfg.sv
rtl/lvt_regs.sv
rtl/lvt_top_ctrl.sv
rtl/lvt_top.sv
rtl/lvt_top_large.sv
