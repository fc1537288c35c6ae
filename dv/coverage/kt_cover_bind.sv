// Binds the cover modules to the design, for the coverage build only.

bind kt_top kt_cover_top u_cover_top (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .pkt_valid_i (m_pkt_tvalid_o),
    .pkt_ready_i (m_pkt_tready_i),
    .vrd_valid_i (m_vrd_tvalid_o),
    .vrd_ready_i (m_vrd_tready_i),
    .exp_valid_i (m_exp_tvalid_o),
    .exp_ready_i (m_exp_tready_i),
    .exp_push_i  (exp_push),
    .exp_reason_i(exp_push_data.reason),
    .in_valid_i  (s_axis_tvalid_i),
    .in_ready_i  (s_axis_tready_o),
    .init_done_i (init_done)
);

bind kt_rx_parser kt_cover_parser u_cover_parser (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (push_q),
    .keyed_i       (keyed),
    .no_l4_i       (no_l4),
    .ip_i          (rec_ip),
    .ipv6_i        (rec_q.ipv6),
    .key_v6_i      (rec_q.info.key_v6),
    .parse_err_i   (rec_q.parse_err),
    .len_sat_i     (rec_q.len_sat),
    .pay_bytes_i   (rec_q.pay_bytes),
    .first_beat_i  (in_valid_q && in_q.beat.first),
    .vlan_outer_i  (vlan_outer),
    .vlan_inner_i  (vlan_inner),
    .first_accept_i(first_accept),
    .port_mode_i   (cfg_i.port_mode),
    .tuser_i       (s_axis_tuser_i),
    .tvalid_i      (s_axis_tvalid_i),
    .mid_i         (mid_q),
    .slice_ready_i (slice_ready),
    .late_keep_i   (late_keep)
);

bind kt_entropy kt_cover_entropy u_cover_entropy (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (req_i.valid),
    .m_i      (m_code),
    .n_i      (req_i.ent_n),
    .ok_i     (ok),
    .payload_i(req_i.payload)
);

bind kt_update_pipe kt_cover_pipe u_cover_pipe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .look_i      (look_en && look_pkt && look_table),
    .hit_i       (tbl_hit),
    .hit_way_i   (tbl_hit_way),
    .evict_i     (tbl_evict),
    .way_i       (tbl_way),
    .count_i     (hit_count),
    .wexp_i      (slot_q[0].wexp),
    .iat_i       (tbl_way_iat),
    .slot_i      (slot_open),
    .meta_valid_i(meta_valid_i),
    .vrd_empty_i (vrd_avail_q == '0),
    .exp_empty_i (exp_avail_q == '0),
    .scan_issue_i(scan_issue),
    .scan_kind_i (scan_kind),
    .scan_req_i  (scan_req)
);

bind kt_feature_alu kt_cover_alu u_cover_alu (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mean_update_i   (ctrl_q[MeanUse].valid && ctrl_q[MeanUse].kind == ALU_UPDATE),
    .mean_iat_first_i(ctrl_q[MeanUse].first[1]),
    .mean_fwd_i      (ctrl_q[MeanUse].fwd),
    .var_update_i    (ctrl_q[VarUse].valid && ctrl_q[VarUse].kind == ALU_UPDATE),
    .var_iat_first_i (ctrl_q[VarUse].first[1]),
    .var_fwd_i       (ctrl_q[VarUse].fwd)
);

bind kt_tree kt_cover_tree u_cover_tree (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (in_i.valid),
    .bank_i      (in_i.bank),
    .bank_valid_i(in_i.bank_valid)
);

bind kt_tree_stage kt_cover_tree_stage #(
    .Level(Level)
) u_cover_stage (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .walk_i     (valid_i && !done_i),
    .leaf_bit_i (node.leaf),
    .take_high_i(take_high)
);

bind kt_regs kt_cover_regs u_cover_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .access_i       (access),
    .write_i        (pwrite_i),
    .addr_i         (paddr_i),
    .strb_i         (pstrb_i),
    .mapped_i       (mapped),
    .read_only_i    (read_only),
    .sel_ctrl_i     (sel_ctrl),
    .ctrl_bad_i     (ctrl_bad),
    .sel_tscale_i   (sel_tscale),
    .tscale_i       (wr_tscale),
    .tscale_locked_i(tscale_locked),
    .sel_cmd_i      (sel_cmd),
    .flush_bit_i    (wr_flush),
    .commit_bit_i   (wr_commit),
    .flush_busy_i   (flush_busy),
    .shadow_busy_i  (shadow_busy),
    .active_busy_i  (inflight_q[active_q] != '0),
    .sel_node_i     (sel_node),
    .commit_i       (commit),
    .first_beat_i   (evt_i.rx_pkt),
    .slverr_i       (pslverr_o)
);
