+define+VT_BUILD_SMALL
+incdir+rtl
rtl/vt_pkg.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeram7_2048x39.sv
rtl/vt_sync.sv
rtl/vt_rst_sync.sv
rtl/vt_ram_1r1w.sv
rtl/vt_ram_1rw.sv
rtl/vt_fifo.sv
rtl/vt_cdc_fifo.sv
rtl/vt_secded_enc.sv
rtl/vt_secded_dec.sv
rtl/vt_tmr_copy.sv
rtl/vt_tmr_cell.sv
rtl/vt_img_word.sv
rtl/vt_img_bank.sv
rtl/vt_in_cfg.sv
rtl/vt_in_chan.sv
rtl/vt_in.sv
rtl/vt_trk.sv
rtl/vt_acd_map.sv
rtl/vt_acd.sv
rtl/vt_cal_port.sv
rtl/vt_cal.sv
rtl/vt_pu.sv
rtl/vt_time.sv
rtl/vt_l2.sv
rtl/vt_menu_image.sv
rtl/vt_menu_gate.sv
rtl/vt_menu_readout.sv
rtl/vt_menu_engine.sv
rtl/vt_menu_ring.sv
rtl/vt_menu.sv
rtl/vt_ro_image.sv
rtl/vt_ro_count.sv
rtl/vt_ro.sv
rtl/vt_spw_tx.sv
rtl/vt_spw_rx.sv
rtl/vt_spw_link.sv
rtl/vt_spw_pkt.sv
rtl/vt_spw_time.sv
rtl/vt_spw.sv
rtl/vt_evt_out.sv
rtl/vt_evt_stream.sv
rtl/vt_evt_msg.sv
rtl/vt_evt.sv
rtl/vt_cfg_crc.sv
rtl/vt_cfg_scrub.sv
rtl/vt_cfg_ctrl.sv
rtl/vt_cfg.sv
rtl/vt_rmap_reply.sv
rtl/vt_rmap.sv
rtl/vt_count_bank.sv
rtl/vt_regs_spw.sv
rtl/vt_regs_rmap.sv
rtl/vt_regs.sv
rtl/vt_mon_count.sv
rtl/vt_mon_engine.sv
rtl/vt_mon_detect.sv
rtl/vt_mon.sv
rtl/vt_top.sv
