# =============================================================================
# fu_csr.sby
# Register file bank rules and APB completion by k-induction
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_csr_mode_fields.v fu_csr.v fu_formal_csr.sv --top fu_formal_csr
prep -top fu_formal_csr

[files]
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_csr_mode_fields.v
rtl/fu_csr.v
rtl/include/fu_defaults.vh
rtl/include/fu_fields.vh
rtl/include/fu_csr_map.vh
dv/formal/fu_formal_csr.sv
