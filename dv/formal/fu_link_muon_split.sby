# =============================================================================
# fu_link_muon_split.sby
# Muons of two passes, by k-induction
# =============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_link_muon.v fu_formal_link_muon.sv --top fu_formal_link_muon -G LATE_MUON=2
prep -top fu_formal_link_muon

[files]
rtl/fu_link_muon.v
rtl/include/fu_defaults.vh
rtl/include/fu_fields.vh
dv/formal/fu_formal_link_muon.sv
