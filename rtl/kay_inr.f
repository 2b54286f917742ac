+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_rr_arb.v
rtl/kay_phase.v
rtl/kay_fp32_add.v
rtl/kay_exact_grid.v
rtl/kay_exact_add.v
rtl/kay_exact_round.v
rtl/kay_secded_enc.v
rtl/kay_secded_dec.v
rtl/kay_upcast_elem.v
rtl/kay_upcast.v
rtl/kay_downcast_elem.v
rtl/kay_downcast.v
rtl/kay_sat_check_elem.v
rtl/kay_sat_check.v
rtl/kay_lookup_arb.v
rtl/kay_pkt_buffer.v
rtl/kay_owner.v
rtl/kay_ingress.v
rtl/kay_stats_port.v
rtl/kay_stats_port2.v
rtl/kay_stats_rmw.v
rtl/kay_stats_group.v
rtl/kay_stats_record.v
rtl/kay_first_error.v
rtl/kay_stats.v
rtl/kay_regs.v
rtl/kay_load_check.v
rtl/kay_group_table.v
rtl/kay_control.v
rtl/kay_tracker_slots.v
rtl/kay_tracker_groups.v
rtl/kay_tracker_decide.v
rtl/kay_tracker_links.v
rtl/kay_chunk_tracker.v
rtl/kay_completion_timer.v
rtl/kay_completion_request.v
rtl/kay_completion_finish.v
rtl/kay_completion_local.v
rtl/kay_completion_tree.v
rtl/kay_completion_link.v
rtl/kay_completion.v
rtl/kay_rotator.v
rtl/kay_lane.v
rtl/kay_bank_sched.v
rtl/kay_acc_bank.v
rtl/kay_work_marks.v
rtl/kay_work_port.v
rtl/kay_replicator.v
rtl/kay_result_xbar.v
rtl/kay_egress_copy.v
rtl/kay_egress_sender.v
rtl/kay_egress.v
rtl/kay_inr.v
