# =============================================================================
# fu_jet_descriptor_cover.sby
# Descriptor bank and mask hold, cover points
# =============================================================================
[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_jet_in_frame.v fu_jet_in_newest.v fu_jet_in_match.v fu_jet_in_keep.v fu_jet_in.v fu_formal_jet_descriptor.sv --top fu_formal_jet_descriptor -G REGIONS=3 -G KEPT=1
prep -top fu_formal_jet_descriptor

[files]
rtl/fu_jet_in_frame.v
rtl/fu_jet_in_newest.v
rtl/fu_jet_in_match.v
rtl/fu_jet_in_keep.v
rtl/fu_jet_in.v
rtl/include/fu_jet_defaults.vh
rtl/include/fu_jet_fields.vh
rtl/include/fu_jet_schedule.vh
dv/jet/formal/fu_formal_jet_descriptor.sv
