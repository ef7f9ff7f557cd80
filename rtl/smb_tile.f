+incdir+rtl/include
rtl/smb_addr_lane.v
rtl/smb_apb_slave.v
rtl/smb_bitmap_stream.v
rtl/smb_cmd_arbiter.v
rtl/smb_collar_rf.v
rtl/smb_collar_rom.v
rtl/smb_collar_sram.v
rtl/smb_comparator.v
rtl/smb_controller.v
rtl/smb_csr.v
rtl/smb_csr_margin.v
rtl/smb_csr_ucode.v
rtl/smb_ctrl_lane.v
rtl/smb_data_expand.v
rtl/smb_diag_log.v
rtl/smb_ecc_count.v
rtl/smb_ecc_decode.v
rtl/smb_ecc_lowest.v
rtl/smb_ecc_regs.v
rtl/smb_ecc_syndrome.v
rtl/smb_ecc_tolerate.v
rtl/smb_fail_tree.v
rtl/smb_lane_select.v
rtl/smb_log_regs.v
rtl/smb_data_gen.v
rtl/smb_fuse_array.v
rtl/smb_fuse_ctrl.v
rtl/smb_fuse_link.v
rtl/smb_fuse_ring.v
rtl/smb_fuse_second.v
rtl/smb_fuse_walk.v
rtl/smb_margin_fail.v
rtl/smb_margin_pin.v
rtl/smb_march_rom.v
rtl/smb_ra_final.v
rtl/smb_ra_slice.v
rtl/smb_ra_table.v
rtl/smb_ram_1r1w.v
rtl/smb_repair_regs.v
rtl/smb_repair_seg.v
rtl/smb_reset_sync.v
rtl/smb_rom_misr.v
rtl/smb_rom_sig_regs.v
rtl/smb_scan_iso.v
rtl/smb_scheduler.v
rtl/smb_sequencer.v
rtl/smb_step_ctl.v
rtl/smb_tp_rules.v
rtl/smb_sync.v
rtl/smb_tap.v
rtl/smb_tap_cdc.v
rtl/smb_top.v
rtl/smb_tp_hold.v
rtl/smb_tp_sig.v
