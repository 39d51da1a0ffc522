# Shared split: every accessing lane served exactly once, at most one word
# per bank in each access. The cover task shows a 4-way conflict and a
# replay held by a sub-word merge.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 480

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_SPLIT_PROOF cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_shared.sv cws_lsu_split_sva_bind.sv cws_lsu_split_props.sv --top cws_lsu_split_props
cover: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_SPLIT_PROOF -D CWS_PROOF_COVER cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_shared.sv cws_lsu_split_sva_bind.sv cws_lsu_split_props.sv --top cws_lsu_split_props
prep -top cws_lsu_split_props

[files]
rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/cws_sram_1rw.sv
rtl/lsu/cws_lsu_shared.sv
formal/cws_lsu_split_sva_bind.sv
formal/cws_lsu_split_props.sv
