# Divergence stack: active plus stacked threads equal the live threads,
# one task per warp
[tasks]
warp0
warp1
warp2
warp3

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
warp0: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_WARP=0 cws_pkg.sv cws_sram_1rw.sv cws_div_stack.sv cws_div_stack_props.sv --top cws_div_stack_props
warp1: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_WARP=1 cws_pkg.sv cws_sram_1rw.sv cws_div_stack.sv cws_div_stack_props.sv --top cws_div_stack_props
warp2: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_WARP=2 cws_pkg.sv cws_sram_1rw.sv cws_div_stack.sv cws_div_stack_props.sv --top cws_div_stack_props
warp3: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_WARP=3 cws_pkg.sv cws_sram_1rw.sv cws_div_stack.sv cws_div_stack_props.sv --top cws_div_stack_props
prep -top cws_div_stack_props

[files]
rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_div_stack.sv
formal/cws_div_stack_props.sv
