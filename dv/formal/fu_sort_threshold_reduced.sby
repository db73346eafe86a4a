# =============================================================================
# fu_sort_threshold_reduced.sby
# Four-key block commutes with every threshold, reduced size
# =============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare fu_sort_block.v fu_formal_sort_threshold.sv --top fu_formal_sort_threshold -G KEY_WIDTH=4 -G BLOCK_SIZE=4 -G STAGE_WIDTH=2
prep -top fu_formal_sort_threshold
memory_map
opt -fast

[files]
rtl/fu_sort_block.v
dv/formal/fu_formal_sort_threshold.sv
