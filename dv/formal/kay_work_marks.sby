# ============================================================================
# kay_work_marks.sby
# Group mark proofs in serve and release mode
# ============================================================================

[tasks]
serve
release
serve_live
release_live

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
serve: read_slang -D FORMAL -G CLEAR_ON_SERVE=1 --single-unit --top kay_work_marks_formal kay_formal_groups16.svh kay_work_marks.v kay_work_marks_props.sv kay_work_marks_formal.sv
release: read_slang -D FORMAL -G CLEAR_ON_SERVE=0 --single-unit --top kay_work_marks_formal kay_formal_groups16.svh kay_work_marks.v kay_work_marks_props.sv kay_work_marks_formal.sv
serve_live: read_slang -D FORMAL -D LIVE -G CLEAR_ON_SERVE=1 -G STEP_WAIT=8 -G MARK_STEPS=16 --single-unit --top kay_work_marks_formal kay_formal_groups16.svh kay_work_marks.v kay_work_marks_props.sv kay_work_marks_formal.sv
release_live: read_slang -D FORMAL -D LIVE -G CLEAR_ON_SERVE=0 -G STEP_WAIT=10 -G MARK_STEPS=18 --single-unit --top kay_work_marks_formal kay_formal_groups16.svh kay_work_marks.v kay_work_marks_props.sv kay_work_marks_formal.sv
prep -top kay_work_marks_formal

[files]
rtl/kay_defs.vh
rtl/kay_work_marks.v
dv/formal/kay_formal_groups16.svh
dv/formal/kay_work_marks_props.sv
dv/formal/kay_work_marks_formal.sv
