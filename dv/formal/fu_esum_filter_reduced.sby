# =============================================================================
# fu_esum_filter_reduced.sby
# Link results into track sum updates at the reduced size
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . fu_ram_1r1w.v fu_esum_accumulate.v fu_esum_tracker.v fu_esum.v fu_formal_esum_filter.sv --top fu_formal_esum_filter -G TRACKS=8 -G HADRONIC=6 -G EM=4 -G PAIR_UNITS=2
prep -top fu_formal_esum_filter
memory_map
opt -fast

[files]
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_esum_accumulate.v
rtl/fu_esum_tracker.v
rtl/fu_esum.v
rtl/include/fu_defaults.vh
rtl/include/fu_fields.vh
rtl/include/fu_descriptor.vh
rtl/include/fu_schedule.vh
rtl/include/fu_csr_map.vh
dv/formal/fu_formal_esum_filter.sv
