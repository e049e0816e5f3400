+incdir+rtl
rtl/smb_ram_1r1w.v
rtl/smb_fifo.v
rtl/smb_rr_pick.v
rtl/smb_regs.v
rtl/smb_regs_bar.v
rtl/smb_regs_msix.v
rtl/smb_regs_apb.v
rtl/smb_regs_mbx.v
rtl/smb_regs_qop.v
rtl/smb_regs_cfg.v
rtl/smb_regs_req.v
rtl/smb_regs_copy.v
rtl/smb_qctx.v
rtl/smb_qctx_qop.v
rtl/smb_qctx_pick.v
rtl/smb_qctx_event.v
rtl/smb_qctx_doorbell.v
rtl/smb_qctx_sq.v
rtl/smb_qctx_cq.v
rtl/smb_arb.v
rtl/smb_arb_group.v
rtl/smb_fetch.v
rtl/smb_ctag.v
rtl/smb_ctag_admit.v
rtl/smb_ctag_tagq.v
rtl/smb_ctag_pool.v
rtl/smb_ctag_xfer.v
rtl/smb_ctag_join.v
rtl/smb_ctag_cid.v
rtl/smb_ctag_move.v
rtl/smb_ctag_stop.v
rtl/smb_ctag_stage.v
rtl/smb_ctag_copy.v
rtl/smb_dptr.v
rtl/smb_dptr_walk.v
rtl/smb_dptr_sgl.v
rtl/smb_dptr_line.v
rtl/smb_dptr_page.v
rtl/smb_pi.v
rtl/smb_pi_field.v
rtl/smb_h2d.v
rtl/smb_h2d_intake.v
rtl/smb_h2d_streams.v
rtl/smb_h2d_stage.v
rtl/smb_h2d_slot.v
rtl/smb_h2d_head.v
rtl/smb_h2d_rotate.v
rtl/smb_h2d_stream.v
rtl/smb_h2d_drain.v
rtl/smb_h2d_meta.v
rtl/smb_d2h.v
rtl/smb_d2h_intake.v
rtl/smb_d2h_ctx.v
rtl/smb_d2h_rdata.v
rtl/smb_d2h_burst.v
rtl/smb_d2h_wseq.v
rtl/smb_d2h_check.v
rtl/smb_d2h_page.v
rtl/smb_d2h_resp.v
rtl/smb_d2h_dram.v
rtl/smb_d2h_event.v
rtl/smb_copy.v
rtl/smb_copy_list.v
rtl/smb_copy_parse.v
rtl/smb_copy_verify.v
rtl/smb_cq.v
rtl/smb_cq_irq.v
rtl/smb_be.v
rtl/smb_err.v
rtl/smb_hif.v
rtl/smb_top.v
