# =============================================================================
# fu_jet_seed_node_direct.sby
# Merge node order and entries once, direct head, by PDR
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-use-before-declare fu_jet_seed_node.v fu_formal_jet_seed_node.sv --top fu_formal_jet_seed_node -G REGISTERED=0
prep -top fu_formal_jet_seed_node

[files]
rtl/fu_jet_seed_node.v
dv/jet/formal/fu_formal_jet_seed_node.sv
