// the cover modules, bound into the units; a bind whose unit is not in a build is ignored

// cmg_pkg fixes eight NEXT registers
bind cmg_agent_next cmg_cover_next u_cov_next (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_q({
      regs_q[7].state,
      regs_q[6].state,
      regs_q[5].state,
      regs_q[4].state,
      regs_q[3].state,
      regs_q[2].state,
      regs_q[1].state,
      regs_q[0].state
    }),
    .state_d({
      regs_d[7].state,
      regs_d[6].state,
      regs_d[5].state,
      regs_d[4].state,
      regs_d[3].state,
      regs_d[2].state,
      regs_d[1].state,
      regs_d[0].state
    }),
    .fwd_valid_i(fwd_valid_i),
    .fwd_state(regs_q[fwd_index].state),
    .rsp_valid_i(rsp_valid_i),
    .rsp_state(regs_q[rsp_index].state),
    .rsp_grant(rsp_i.hdr.mtype == MsgGrant),
    .rsp_nack(rsp_i.hdr.mtype == MsgNack),
    .rel_clears_poison(rel_fire_i && rel_clear_i && regs_q[rel_index_i].poison),
    .shared_q({
      regs_q[7].shared,
      regs_q[6].shared,
      regs_q[5].shared,
      regs_q[4].shared,
      regs_q[3].shared,
      regs_q[2].shared,
      regs_q[1].shared,
      regs_q[0].shared
    }),
    .fwd_count(fwd_i.hdr.mtype == MsgCount),
    .fwd_shared(regs_q[fwd_index].shared),
    .rsp_active_ack(rsp_i.hdr.mtype == MsgActiveAck),
    .pass_on_grant(rsp_valid_i && rsp_i.hdr.mtype == MsgGrant && regs_q[rsp_index].shared &&
                   regs_d[rsp_index].send_grant && !regs_q[rsp_index].send_grant),
    .pass_on_fwd(fwd_valid_i && fwd_i.hdr.mtype == MsgFwd && regs_d[fwd_index].send_grant &&
                 !regs_q[fwd_index].send_grant),
    .active_counted(defer_req_taken_i && !regs_q[defer_req_index].send_acq &&
                    !regs_q[defer_req_index].send_rel && regs_q[defer_req_index].count_valid),
    .release_all(release_all_i),
    .poison_policy(csr_cfg_i.poison_policy)
);

bind cmg_qlock_home cmg_cover_qlock_home #(
    .Ways(Ways)
) u_cov_qlock_home (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .decide(s2_valid_q),
    .bypass_first(s2_from_w1_q),
    .bypass_second(s2_from_w2_q),
    .acq_hit_free_tail(s2_q.op == OpAcq && |u_decide.hit && !u_decide.entry.tail_valid),
    .acq_hit_tail(s2_q.op == OpAcq && |u_decide.hit && u_decide.entry.tail_valid),
    .acq_alloc_free(s2_q.op == OpAcq && !(|u_decide.hit) && |u_decide.free),
    .acq_alloc_evict(s2_q.op == OpAcq && !(|u_decide.hit) && !(|u_decide.free) &&
                     |u_decide.evictable),
    .acq_nack(s2_q.op == OpAcq && !(|u_decide.hit) && !(|u_decide.free) &&
              !(|u_decide.evictable)),
    .rel_from_tail(s2_q.op == OpRel && !s2_q.shared && |u_decide.hit && u_decide.tail_is_src),
    .rel_dropped(s2_q.op == OpRel && !s2_q.shared && !(|u_decide.hit && u_decide.tail_is_src)),
    .rel_poison(s2_q.poison),
    .poisoned_grant(s2_q.op == OpAcq && |u_decide.hit && !u_decide.entry.tail_valid &&
                    u_decide.entry.poisoned),
    .op(s2_q),
    .current(current),
    .hit(u_decide.hit),
    .stored(s2_stored_q[u_decide.hit_way]),
    .entry(u_decide.entry),
    .updated(u_decide.updated),
    .lower_size(u_decide.lower_size),
    .from_leader(u_decide.from_leader),
    .rule7(u_decide.rule7),
    .idle_after(u_decide.idle_after),
    .fwd_push(fwd_push),
    .rsp_push(rsp_push),
    .link_only(u_decide.link_only),
    .input_held_two(req_valid_i && !req_ready_o && !sweep_active_q &&
                    ((s0_fwd_slots == 2'd2 && fwd_room_one_q && !fwd_room_two_q) ||
                     (s0_rsp_slots == 2'd2 && rsp_room_one_q && !rsp_room_two_q)))
);

bind cmg_agent_window cmg_cover_window u_cov_window (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .launch             (wr_fire && wr_launch && wr_any_strobe),
    .launch_offset      (wr_offset),
    .launch_state       (current.state),
    .status_read        (u_regs.rd_fire && !u_regs.rd_page &&
                         (u_regs.rd_offset == WinStatus || u_regs.rd_offset == WinWait)),
    .status_code        (wins_q[u_regs.rd_window].code),
    .slverr_page_write  (wr_fire && wr_page && wr_err),
    .slverr_launch      (wr_fire && wr_launch && wr_err),
    .slverr_offset_write(wr_fire && !wr_page && !wr_launch && wr_err),
    .slverr_page_read   (u_regs.rd_fire && u_regs.rd_page && u_regs.rd_data.err),
    .slverr_offset_read (u_regs.rd_fire && !u_regs.rd_page && u_regs.rd_data.err),
    .status_shared      (u_regs.rd_data.data[StatusSharedBit]),
    .rel_clear_shared   (rel_fire_o && rel_clear_o && current.shared)
);

bind cmg_axi_sub cmg_cover_axi u_cov_axi (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .axi_req_i(axi_req_i),
    .axi_rsp_o(axi_rsp_o)
);

bind cmg_gate_ctl cmg_cover_gate u_cov_gate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .requesting (wait_req_q),
    .completion (completion),
    .irq_i      (irq_i),
    .bus_valid_i(bus_valid_i),
    .clear_i    (clear_i),
    .wait_ack_i (wait_ack_i),
    .read_owed_q(read_owed_q),
    .r_done_i   (r_done_i)
);

bind cmg_recovery cmg_cover_recovery u_cov_recovery (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_q      (state_q),
    .clear_i      (clear_i),
    .clear_q      (clear_q),
    .lock_held    (|lock_held_i),
    .next_busy_i  (next_busy_i),
    .wake_busy_i  (wake_busy_i),
    .purge_stalled(purge_valid_o && !purge_taken_i),
    .outstanding  (outstanding_q != '0)
);

bind cmg_noc_output cmg_cover_noc_output #(
    .CreditW(CreditW)
) u_cov_noc_output (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_i),
    .credit_req(credit_q[0]),
    .credit_fwd(credit_q[1]),
    .credit_rsp(credit_q[2])
);

bind cmg_recovery_log cmg_cover_log u_cov_log (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .full      (full),
    .drop      (drop),
    .slice_drop(drop_count != StatusW'(drop))
);

// slice 0 stands for every slice
bind cmg_csr cmg_cover_csr u_cov_csr (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .acq_full(count_q[0][CountAcq] == '1),
    .acq_contended_full(count_q[0][CountAcqContended] == '1),
    .range_blocked_full(count_q[0][CountRangeBlocked] == '1),
    .amo_full(count_q[0][CountAmo] == '1),
    .wait_full(count_q[0][CountWait] == '1),
    .barrier_full(count_q[0][CountBarrier] == '1),
    .acq_shared_full(count_q[0][CountAcqShared] == '1),
    .drain_grant_full(count_q[0][CountDrainGrant] == '1),
    .chi_op_full(count_q[0][CountChiOp] == '1),
    .chi_err_full(count_q[0][CountChiErr] == '1),
    .wait_sum_full(gen_slice[0].full_q),
    .wait_max_full(wait_max_q[0] == '1)
);

bind cmg_range_entries cmg_cover_range u_cov_range (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .nested         (dec_valid_q && dec_op_q.op == OpGroup && own_inside),
    .block_set      (refuse_room && !dec_block),
    .block_cleared  (pass_clear && dec_block),
    .full_on_arrival(refuse_full && !dec_op_q.in_pass),
    .full_in_pass   (refuse_full && dec_op_q.in_pass),
    .grant_in_pass  (grant && dec_op_q.in_pass),
    .purge_held     (purge_i && purge_held != '0)
);

bind cmg_amo_unit cmg_cover_amo u_cov_amo (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni && run_i),
    .amo             (s2_valid_q && s2_q.kind == KindAmo),
    .op              (s2_q.op),
    .size64          (s2_q.size64),
    .wake            (s2_q.wake),
    .bypass_corrected(s1_valid_q && s1_select_q != '0 && s1_source.corrected)
);

bind cmg_waiter cmg_cover_waiter u_cov_waiter (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .full_push(full_push)
);

bind cmg_barrier cmg_cover_barrier u_cov_barrier (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .one_member(s1_valid_q && s1_q.op == OpArrive && s1_q.members == 1 && !bad_members)
);
