# Barrier-build divergence unit: thread accounting with the answer latency and
# ready-low run, and the steps of the rotation bound (slot count and yield,
# election, pc row)
[tasks]
accounting
yield
election
pc_row

[options]
mode prove
timeout 240
yield: depth 3
election: depth 6
pc_row: depth 6

[engines]
accounting: abc pdr
yield: smtbmc bitwuzla
election: smtbmc bitwuzla
pc_row: smtbmc bitwuzla

[script]
accounting: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_ACCOUNTING cws_pkg.sv cws_div_barrier_release.sv cws_div_barrier_elect.sv cws_div_barrier.sv cws_div_barrier_props.sv --top cws_div_barrier_props
yield: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_ROTATION -D CWS_PROOF_YIELD cws_pkg.sv cws_div_barrier_release.sv cws_div_barrier_elect.sv cws_div_barrier.sv cws_div_barrier_props.sv --top cws_div_barrier_props
election: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_ROTATION -D CWS_PROOF_ELECTION cws_pkg.sv cws_div_barrier_release.sv cws_div_barrier_elect.sv cws_div_barrier.sv cws_div_barrier_props.sv --top cws_div_barrier_props
pc_row: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_ROTATION -D CWS_PROOF_PC_ROW cws_pkg.sv cws_div_barrier_release.sv cws_div_barrier_elect.sv cws_div_barrier.sv cws_div_barrier_props.sv --top cws_div_barrier_props
prep -top cws_div_barrier_props

[files]
rtl/cws_pkg.sv
rtl/cws_div_barrier_release.sv
rtl/cws_div_barrier_elect.sv
rtl/cws_div_barrier.sv
formal/cws_div_barrier_props.sv
