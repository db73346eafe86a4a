# =============================================================================
# fu_out_order.sby
# Output event order, time and drops, by induction
# =============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_out.v fu_formal_out_order.sv --top fu_formal_out_order
prep -top fu_formal_out_order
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
dv/formal/fu_formal_out_order.sv
