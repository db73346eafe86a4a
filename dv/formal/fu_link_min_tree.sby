# =============================================================================
# fu_link_min_tree.sby
# Minimum tree picks the lowest-index minimum, by k-induction
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-use-before-declare fu_link_min_tree.v fu_formal_link_min_tree.sv --top fu_formal_link_min_tree
prep -top fu_formal_link_min_tree

[files]
rtl/fu_link_min_tree.v
dv/formal/fu_formal_link_min_tree.sv
