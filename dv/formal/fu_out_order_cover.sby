# =============================================================================
# fu_out_order_cover.sby
# Drops and late headers reached on the order harness
# =============================================================================
[options]
mode cover
depth 120
skip 113

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_out.v fu_formal_out_order.sv --top fu_formal_out_order -G CHECK_WORDS=0 -G COVER_TRACE=1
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
