// Handshake checkers on the internal streams

// Streams with valid and ready
bind bnv_top bnv_hs_check u_hs_sqdb (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(sqdb_valid),
    .i_ready(sqdb_ready)
);

bind bnv_top bnv_hs_check u_hs_cqdb (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cqdb_valid),
    .i_ready(cqdb_ready)
);

bind bnv_top bnv_hs_check u_hs_msix (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(msix_valid),
    .i_ready(msix_ready)
);

bind bnv_top bnv_hs_check u_hs_asqe (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(asqe_valid),
    .i_ready(asqe_ready)
);

bind bnv_top bnv_hs_check u_hs_acpl (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(acpl_valid),
    .i_ready(acpl_ready)
);

bind bnv_top bnv_hs_check u_hs_cqres (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cqres_valid),
    .i_ready(cqres_ready)
);

bind bnv_top bnv_hs_check u_hs_fetch_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(fetch_rd_valid),
    .i_ready(fetch_rd_ready)
);

bind bnv_top bnv_hs_check u_hs_fetch_beat (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(fetch_beat_valid),
    .i_ready(fetch_beat_ready)
);

bind bnv_top bnv_hs_check u_hs_sqe (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(sqe_valid),
    .i_ready(sqe_ready)
);

bind bnv_top bnv_hs_check u_hs_sqhead (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(sqhead_valid),
    .i_ready(sqhead_ready)
);

bind bnv_top bnv_hs_check u_hs_disp (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(disp_valid),
    .i_ready(disp_ready)
);

bind bnv_top bnv_hs_check u_hs_done (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(done_valid),
    .i_ready(done_ready)
);

bind bnv_top bnv_hs_check u_hs_cpl (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cpl_valid),
    .i_ready(cpl_ready)
);

bind bnv_top bnv_hs_check u_hs_err (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(err_valid),
    .i_ready(err_ready)
);

bind bnv_top bnv_hs_check u_hs_trk_err (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(trk_err_valid),
    .i_ready(trk_err_ready)
);

bind bnv_top bnv_hs_check u_hs_ctx (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(ctx_valid),
    .i_ready(ctx_ready)
);

bind bnv_top bnv_hs_check u_hs_xfer (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(xfer_valid),
    .i_ready(xfer_ready)
);

bind bnv_top bnv_hs_check u_hs_xerr (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(xerr_valid),
    .i_ready(xerr_ready)
);

bind bnv_top bnv_hs_check u_hs_seg (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(seg_valid),
    .i_ready(seg_ready)
);

bind bnv_top bnv_hs_check u_hs_list_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(list_rd_valid),
    .i_ready(list_rd_ready)
);

bind bnv_top bnv_hs_check u_hs_list_beat (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(list_beat_valid),
    .i_ready(list_beat_ready)
);

bind bnv_top bnv_hs_check u_hs_placed (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(placed_valid),
    .i_ready(placed_ready)
);

bind bnv_top bnv_hs_check u_hs_sent (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(sent_valid),
    .i_ready(sent_ready)
);

bind bnv_top bnv_hs_check u_hs_cplwr (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cplwr_valid),
    .i_ready(cplwr_ready)
);

bind bnv_top bnv_hs_check u_hs_alloc (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(alloc_valid),
    .i_ready(alloc_ready)
);

bind bnv_top bnv_hs_check u_hs_hwr (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(hwr_valid),
    .i_ready(hwr_ready)
);

bind bnv_top bnv_hs_check u_hs_hrd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(hrd_valid),
    .i_ready(hrd_ready)
);

bind bnv_top bnv_hs_check u_hs_bwr (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(bwr_valid),
    .i_ready(bwr_ready)
);

bind bnv_top bnv_hs_check u_hs_brd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(brd_valid),
    .i_ready(brd_ready)
);

bind bnv_top bnv_hs_check u_hs_crd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(crd_valid),
    .i_ready(crd_ready)
);

bind bnv_top bnv_hs_check u_hs_drd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(drd_valid),
    .i_ready(drd_ready)
);

bind bnv_top bnv_hs_check u_hs_trk (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(trk_valid),
    .i_ready(trk_ready)
);

bind bnv_top bnv_hs_check u_hs_trk_rsp (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(trk_rsp_valid),
    .i_ready(trk_rsp_ready)
);

bind bnv_top bnv_hs_check u_hs_dsm (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(dsm_valid),
    .i_ready(dsm_ready)
);

bind bnv_top bnv_hs_check u_hs_dsm_done (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(dsm_done_valid),
    .i_ready(dsm_done_ready)
);

bind bnv_top bnv_hs_check u_hs_wd_timeout (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(wd_timeout_valid),
    .i_ready(wd_timeout_ready)
);

// Pulses without ready
bind bnv_top bnv_hs_check u_hs_cfg_wr (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cfg_wr_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_cfg_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cfg_rd_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_arb_cfg_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(arb_cfg_rd_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_cmd_cfg_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cmd_cfg_rd_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_sched_cfg_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(sched_cfg_rd_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_trk_cfg_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(trk_cfg_rd_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_cpl_cfg_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cpl_cfg_rd_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_exc_cfg_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(exc_cfg_rd_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_msix_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(msix_rvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_cqres_rsp (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cqres_rsp_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_tag_free (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(tag_free_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_exc_err (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(exc_err_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_free (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(free_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_avail (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(avail_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_dma_cancel (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(dma_cancel_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_hrd_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(hrd_rvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_brd_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(brd_rvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_crd_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(crd_rvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_drd_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(drd_rvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_wd_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(wd_arm_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_wd_disarm (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(wd_disarm_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_sq_delete (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(sq_delete_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_cancel (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cancel_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_cancel_rsp (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(cancel_rsp_valid),
    .i_ready(1'b0)
);

// Ready of the block toward the host, DRAM, firmware and back end

bind bnv_top bnv_hs_check u_hs_port_host_b (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_host_bready)
);

bind bnv_top bnv_hs_check u_hs_port_host_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_host_rready)
);

bind bnv_top bnv_hs_check u_hs_port_dram_b (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_dram_bready)
);

bind bnv_top bnv_hs_check u_hs_port_dram_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_dram_rready)
);

bind bnv_top bnv_hs_check u_hs_port_bar_aw (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_bar_awready)
);

bind bnv_top bnv_hs_check u_hs_port_bar_w (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_bar_wready)
);

bind bnv_top bnv_hs_check u_hs_port_bar_ar (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_bar_arready)
);

bind bnv_top bnv_hs_check u_hs_port_fw_aw (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_fw_awready)
);

bind bnv_top bnv_hs_check u_hs_port_fw_w (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_fw_wready)
);

bind bnv_top bnv_hs_check u_hs_port_fw_ar (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_fw_arready)
);

bind bnv_top bnv_hs_check u_hs_port_be_rdata (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_be_rdata_ready)
);

bind bnv_top bnv_hs_check u_hs_port_be_rsp (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(1'b0),
    .i_ready(o_be_rsp_ready)
);

// Valid of the block toward the host, DRAM, firmware and back end

bind bnv_top bnv_hs_check u_hs_port_host_aw (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_host_awvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_host_w (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_host_wvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_host_ar (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_host_arvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_bar_b (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_bar_bvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_bar_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_bar_rvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_dram_aw (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_dram_awvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_dram_w (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_dram_wvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_dram_ar (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_dram_arvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_fw_b (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_fw_bvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_fw_r (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_fw_rvalid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_be_req (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_be_req_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_be_wdata (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_be_wdata_valid),
    .i_ready(1'b0)
);

bind bnv_top bnv_hs_check u_hs_port_hint (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_valid(o_hint_valid),
    .i_ready(1'b0)
);
