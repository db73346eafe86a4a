# =============================================================================
# fu_esum_accumulate_cover.sby
# Repeated, interleaved and saturated track sums are reached
# =============================================================================
[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_esum_accumulate.v fu_formal_esum_accumulate.sv --top fu_formal_esum_accumulate
prep -top fu_formal_esum_accumulate

[files]
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_esum_accumulate.v
rtl/include/fu_defaults.vh
rtl/include/fu_fields.vh
dv/formal/fu_formal_esum_accumulate.sv
