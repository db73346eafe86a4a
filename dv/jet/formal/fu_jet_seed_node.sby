# =============================================================================
# fu_jet_seed_node.sby
# Merge node order and entries once, registered head, by PDR
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-use-before-declare fu_jet_seed_node.v fu_formal_jet_seed_node.sv --top fu_formal_jet_seed_node -G REGISTERED=1
prep -top fu_formal_jet_seed_node

[files]
rtl/fu_jet_seed_node.v
dv/jet/formal/fu_formal_jet_seed_node.sv
