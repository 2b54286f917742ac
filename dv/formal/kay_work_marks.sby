# ============================================================================
# kay_work_marks.sby
# Group mark proofs in serve and release mode
# ============================================================================

[tasks]
serve
release

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
serve: read_slang -D FORMAL -G CLEAR_ON_SERVE=1 --single-unit --top kay_work_marks_formal kay_formal_groups16.svh kay_work_marks.v kay_work_marks_props.sv kay_work_marks_formal.sv
release: read_slang -D FORMAL -G CLEAR_ON_SERVE=0 --single-unit --top kay_work_marks_formal kay_formal_groups16.svh kay_work_marks.v kay_work_marks_props.sv kay_work_marks_formal.sv
prep -top kay_work_marks_formal

[files]
rtl/kay_defs.vh
rtl/kay_work_marks.v
dv/formal/kay_formal_groups16.svh
dv/formal/kay_work_marks_props.sv
dv/formal/kay_work_marks_formal.sv
