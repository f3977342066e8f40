+incdir+${CJ_ROOT}/rtl/include
${CJ_ROOT}/rtl/cj_rst_sync.v
${CJ_ROOT}/rtl/cj_sync.v
${CJ_ROOT}/rtl/cj_fifo.v
${CJ_ROOT}/rtl/cj_ram_sp.v
${CJ_ROOT}/rtl/cj_ram_tile.v
${CJ_ROOT}/rtl/cj_ram_dp.v
${CJ_ROOT}/rtl/cj_ram_dpm.v
${CJ_ROOT}/rtl/cj_tbl_in.v
${CJ_ROOT}/rtl/cj_crc32_d64.v
${CJ_ROOT}/rtl/cj_crc16_d8.v
${CJ_ROOT}/rtl/cj_trk.v
${CJ_ROOT}/rtl/cj_cwd.v
${CJ_ROOT}/rtl/cj_hdlc_rx_deframe.v
${CJ_ROOT}/rtl/cj_hdlc_rx_seg.v
${CJ_ROOT}/rtl/cj_hdlc_ing.v
${CJ_ROOT}/rtl/cj_hdlc_tx_line.v
${CJ_ROOT}/rtl/cj_hdlc_tx_head.v
${CJ_ROOT}/rtl/cj_hdlc_tx_ring.v
${CJ_ROOT}/rtl/cj_hdlc_egr.v
${CJ_ROOT}/rtl/cj_fcm_ing.v
${CJ_ROOT}/rtl/cj_fcm_egr.v
${CJ_ROOT}/rtl/cj_axg_cfg.v
${CJ_ROOT}/rtl/cj_axg_pack.v
${CJ_ROOT}/rtl/cj_axg_cut.v
${CJ_ROOT}/rtl/cj_axg_grid.v
${CJ_ROOT}/rtl/cj_axg_acc.v
${CJ_ROOT}/rtl/cj_axg_fifo2w.v
${CJ_ROOT}/rtl/cj_axc_gather.v
${CJ_ROOT}/rtl/cj_bld_tl.v
${CJ_ROOT}/rtl/cj_bld_pf.v
${CJ_ROOT}/rtl/cj_bld_asm.v
${CJ_ROOT}/rtl/cj_bld_gen.v
${CJ_ROOT}/rtl/cj_axc_scatter.v
${CJ_ROOT}/rtl/cj_pkt_buf.v
${CJ_ROOT}/rtl/cj_pkt_cb.v
${CJ_ROOT}/rtl/cj_pkt_cls.v
${CJ_ROOT}/rtl/cj_pkt_ftab.v
${CJ_ROOT}/rtl/cj_pkt_in.v
${CJ_ROOT}/rtl/cj_pkt_page.v
${CJ_ROOT}/rtl/cj_pkt_wr.v
${CJ_ROOT}/rtl/cj_pkt.v
${CJ_ROOT}/rtl/cj_pob_stage.v
${CJ_ROOT}/rtl/cj_pob_wr_run.v
${CJ_ROOT}/rtl/cj_pob_wr_close.v
${CJ_ROOT}/rtl/cj_pob_wr.v
${CJ_ROOT}/rtl/cj_pob_rd.v
${CJ_ROOT}/rtl/cj_pob_out.v
${CJ_ROOT}/rtl/cj_pob_ctab.v
${CJ_ROOT}/rtl/cj_pob_cwin.v
${CJ_ROOT}/rtl/cj_pob_crd.v
${CJ_ROOT}/rtl/cj_pob.v
${CJ_ROOT}/rtl/cj_bld.v
${CJ_ROOT}/rtl/cj_prs_rxq.v
${CJ_ROOT}/rtl/cj_prs_len.v
${CJ_ROOT}/rtl/cj_prs_cls.v
${CJ_ROOT}/rtl/cj_prs_disp.v
${CJ_ROOT}/rtl/cj_prs_flow.v
${CJ_ROOT}/rtl/cj_prs_rdbfn.v
${CJ_ROOT}/rtl/cj_prs_arb.v
${CJ_ROOT}/rtl/cj_prs_cmq.v
${CJ_ROOT}/rtl/cj_prs.v
${CJ_ROOT}/rtl/cj_sch_queue.v
${CJ_ROOT}/rtl/cj_sch_order.v
${CJ_ROOT}/rtl/cj_sch_pick.v
${CJ_ROOT}/rtl/cj_sch_guard.v
${CJ_ROOT}/rtl/cj_sch_gap.v
${CJ_ROOT}/rtl/cj_sch_gap_run.v
${CJ_ROOT}/rtl/cj_sch_fmt.v
${CJ_ROOT}/rtl/cj_sch_eng.v
${CJ_ROOT}/rtl/cj_sch.v
${CJ_ROOT}/rtl/cj_reg_apb.v
${CJ_ROOT}/rtl/cj_reg_cnt.v
${CJ_ROOT}/rtl/cj_reg_fcnt.v
${CJ_ROOT}/rtl/cj_reg_cmt_map.v
${CJ_ROOT}/rtl/cj_reg_cmt_scan.v
${CJ_ROOT}/rtl/cj_reg_commit.v
${CJ_ROOT}/rtl/cj_reg.v
${CJ_ROOT}/rtl/cj_link.v
${CJ_ROOT}/rtl/cj_roe_top.v
