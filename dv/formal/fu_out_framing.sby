# =============================================================================
# fu_out_framing.sby
# Output events whole and retired once, by PDR
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_out.v fu_formal_out.sv --top fu_formal_out -G CANDIDATES=2 -G CHECK_STREAM=0
prep -top fu_formal_out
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
dv/formal/fu_formal_out.sv
