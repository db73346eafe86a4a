# =============================================================================
# fu_jet_seed_tree.sby
# Seed tree pops refill every node, full size, by PDR
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-use-before-declare -I . fu_jet_cone.v fu_jet_seed_node.v fu_jet_seed_tree.v fu_jet_seed.v fu_formal_jet_seed_tree.sv --top fu_formal_jet_seed_tree -G REGIONS=18 -G KEPT=8
prep -top fu_formal_jet_seed_tree

[files]
rtl/fu_jet_cone.v
rtl/fu_jet_seed_node.v
rtl/fu_jet_seed_tree.v
rtl/fu_jet_seed.v
rtl/include/fu_jet_defaults.vh
rtl/include/fu_jet_fields.vh
rtl/include/fu_jet_schedule.vh
dv/jet/formal/fu_formal_jet_seed_tree.sv
