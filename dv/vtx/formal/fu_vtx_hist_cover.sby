# =============================================================================
# fu_vtx_hist_cover.sby
# Partial histogram updates and saturation, cover points
# =============================================================================
[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_vtx_hist.v fu_formal_vtx_hist.sv --top fu_formal_vtx_hist
prep -top fu_formal_vtx_hist

[files]
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_vtx_hist.v
rtl/include/fu_vtx_fields.vh
dv/vtx/formal/fu_formal_vtx_hist.sv
