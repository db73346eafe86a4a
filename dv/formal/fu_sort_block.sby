# =============================================================================
# fu_sort_block.sby
# One-bit block sorts and permutes over the whole program
# =============================================================================
[options]
mode bmc
depth 28

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare fu_sort_block.v fu_formal_sort_block.sv --top fu_formal_sort_block -G KEY_WIDTH=1
prep -top fu_formal_sort_block
memory_map
opt -fast

[files]
rtl/fu_sort_block.v
dv/formal/fu_formal_sort_block.sv
