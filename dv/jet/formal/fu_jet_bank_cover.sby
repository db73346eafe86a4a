# =============================================================================
# fu_jet_bank_cover.sby
# Store bank ownership, cover points
# =============================================================================
[options]
mode cover
depth 72

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_jet_in_frame.v fu_jet_in_newest.v fu_jet_in_match.v fu_jet_in_keep.v fu_jet_in.v fu_jet_store.v fu_formal_jet_bank.sv --top fu_formal_jet_bank -G REGIONS=2 -G KEPT=2
prep -top fu_formal_jet_bank
memory_map
opt_clean
stat

[files]
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_jet_in_frame.v
rtl/fu_jet_in_newest.v
rtl/fu_jet_in_match.v
rtl/fu_jet_in_keep.v
rtl/fu_jet_in.v
rtl/fu_jet_store.v
rtl/include/fu_jet_defaults.vh
rtl/include/fu_jet_fields.vh
rtl/include/fu_jet_schedule.vh
dv/jet/formal/fu_formal_jet_bank.sv
