# =============================================================================
# fu_out_drop.sby
# Output event order across a drop or a late header, bounded
# =============================================================================
[options]
mode bmc
depth 120

[engines]
abc bmc3

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_out.v fu_formal_out_drop.sv --top fu_formal_out_drop
prep -top fu_formal_out_drop
memory_map
opt -fast

[files]
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_out.v
rtl/include/fu_defaults.vh
rtl/include/fu_fields.vh
rtl/include/fu_descriptor.vh
rtl/include/fu_schedule.vh
rtl/include/fu_csr_map.vh
dv/formal/fu_formal_out_drop.sv
