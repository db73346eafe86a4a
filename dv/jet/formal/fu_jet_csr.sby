# =============================================================================
# fu_jet_csr.sby
# Staging and commit rule of the registers, by PDR
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-use-before-declare -I . fu_jet_csr.v fu_formal_jet_csr.sv --top fu_formal_jet_csr -G REGIONS=2 -G KEPT=2
prep -top fu_formal_jet_csr

[files]
rtl/fu_jet_csr.v
rtl/include/fu_jet_defaults.vh
rtl/include/fu_jet_fields.vh
rtl/include/fu_jet_csr_map.vh
rtl/include/fu_jet_schedule.vh
dv/jet/formal/fu_formal_jet_csr.sv
