+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_rr_arb.v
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
dv/checkers/kay_chunk_tracker_checker.sv
dv/checkers/kay_completion_checker.sv
dv/checkers/kay_tracker_cover.sv
dv/unit/tracker/tb_tracker.sv
