# =============================================================================
# fu_sort_block_reduced.sby
# One-bit block of four keys sorts and permutes, reduced size
# =============================================================================
[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare fu_sort_block.v fu_formal_sort_block.sv --top fu_formal_sort_block -G KEY_WIDTH=1 -G BLOCK_SIZE=4
prep -top fu_formal_sort_block
memory_map
opt -fast

[files]
rtl/fu_sort_block.v
dv/formal/fu_formal_sort_block.sv
