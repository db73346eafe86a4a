# =============================================================================
# fu_in_frame.sby
# Frame tracker proof by k-induction
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_in_frame.v fu_formal_in_frame.sv --top fu_formal_in_frame
prep -top fu_formal_in_frame

[files]
rtl/fu_in_frame.v
rtl/include/fu_fields.vh
dv/formal/fu_formal_in_frame.sv
