# =============================================================================
# fu_jet_out.sby
# Result frame schedule and framing, by PDR
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-use-before-declare -I . fu_jet_out.v fu_formal_jet_out.sv --top fu_formal_jet_out -G REGIONS=2
prep -top fu_formal_jet_out

[files]
rtl/fu_jet_out.v
rtl/include/fu_jet_defaults.vh
rtl/include/fu_jet_fields.vh
rtl/include/fu_jet_schedule.vh
dv/jet/formal/fu_formal_jet_out.sv
