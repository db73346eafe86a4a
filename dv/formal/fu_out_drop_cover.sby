# =============================================================================
# fu_out_drop_cover.sby
# Drops and late headers are reached within the drop proof's bound
# =============================================================================
[options]
mode cover
depth 120
skip 113

[engines]
smtbmc yices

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
