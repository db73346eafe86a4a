# =============================================================================
# fu_pv_vertex.sby
# Vertex choice, primary tracks and reference list, by k-induction
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_pv.v fu_formal_pv.sv --top fu_formal_pv
prep -top fu_formal_pv
memory_map
opt -fast

[files]
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_pv.v
rtl/include/fu_defaults.vh
rtl/include/fu_fields.vh
rtl/include/fu_descriptor.vh
rtl/include/fu_schedule.vh
rtl/include/fu_csr_map.vh
dv/formal/fu_formal_pv.sv
