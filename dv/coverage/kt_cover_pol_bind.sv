// Binds the policer's cover modules to the engine, for the coverage build only.

bind kt_pol_top kt_cover_pol_top u_cover_pol_top (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .vrd_valid_i(s_vrd_tvalid_i),
    .rec_valid_i(rec_valid),
    .hold_i     (rate_hold),
    .init_done_i(init_done)
);

bind kt_pol_pipe kt_cover_pol_pipe u_cover_pol_pipe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .look_i         (look_en && look_pkt),
    .keyed_i        (op0_q.keyed),
    .any_hit_i      (any_hit),
    .hit_sub_i      (hit_sub == 1'b1),
    .pick_sub_i     (pick_sub == 1'b1),
    .tie_i          (u_choose.busy_count[0] == u_choose.busy_count[1]),
    .pick_free_i    (u_choose.sub_free[pick_sub]),
    .all_busy_i     (all_busy),
    .byp_hit_i      (|(view_own_q & view_byp_q)),
    .byp_other_i    (|view_byp_q && !use_pair && !(|(view_own_q & view_byp_q))),
    .byp_one_set_i  (|view_byp_q && op1_q.set[~op1_q.sub] != op0_q.set[~op1_q.sub]),
    .meter_i        (meter_en),
    .metered_i      (op1_q.metered),
    .colour_i       (colour),
    .drop_red_i     (drop_red),
    .drop_pace_i    (drop_pace),
    .pace_i         (op1_q.b_pace),
    .delay_i        (delay != '0),
    .scrub_i        (phase_q == 2'd1 && op1_q.kind == KIND_SCRUB),
    .scrub_way_i    (op1_q.wr_way),
    .scrub_sub_i    (op1_q.sub == 1'b1),
    .scrub_pair_i   (op1_q.wr_pair),
    .slot_i         (slot_open),
    .running_i      (running),
    .op_valid_i     (op_valid_i),
    .credit_i       (out_credit_i),
    .forced_i       (scrub_forced),
    .time_i         (time_ns_i),
    .pkt_issue_i    (pkt_issue),
    .drain_i        (state_q == ST_DRAIN),
    .sweep_i        (state_q == ST_SWEEP),
    .sweep_last_i   (sweep_last),
    .init_done_i    (init_done_q)
);

bind kt_pol_regs kt_cover_pol_regs u_cover_pol_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .access_i      (access),
    .write_i       (pwrite_i),
    .addr_low_i    (paddr_i[1:0]),
    .strb_i        (pstrb_i),
    .mapped_i      (mapped),
    .read_only_i   (read_only),
    .sel_prof_tol_i(sel_prof_tol),
    .range_err_i   (range_err),
    .slverr_i      (pslverr_o)
);

bind kt_pol_join kt_cover_pol_join u_cover_pol_join (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .first_i  (s_pkt_tvalid_i && !mid_q && !hold_first_i),
    .admit_i  (admit),
    .push_i   (rec_push),
    .len_sat_i(rec_new.len_sat)
);
