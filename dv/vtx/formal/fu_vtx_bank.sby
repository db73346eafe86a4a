# =============================================================================
# fu_vtx_bank.sby
# Histogram bank ownership from link ports to merge reads
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-use-before-declare -I . fu_reset_sync.v fu_ram_1r1w.v fu_vtx_in_frame.v fu_vtx_in_newest.v fu_vtx_in.v fu_vtx_hist.v fu_vtx_merge_tree.v fu_vtx_merge.v fu_vtx_peak.v fu_vtx_reciprocal.v fu_vtx_centroid.v fu_vtx_out.v fu_vtx_csr.v fu_vtx_top.v fu_formal_vtx_bank.sv --top fu_formal_vtx_bank -G TRACK_LINKS=2 -G LINK_TRACKS=2
prep -top fu_formal_vtx_bank
cutpoint t:$mem_v2
select -assert-count 8 w:u_top.csr_*
cutpoint w:u_top.csr_*
opt_clean
stat

[files]
rtl/fu_reset_sync.v
rtl/fu_ram_1r1w.v
rtl/include/fu_ram_choice.vh
rtl/fu_vtx_in_frame.v
rtl/fu_vtx_in_newest.v
rtl/fu_vtx_in.v
rtl/fu_vtx_hist.v
rtl/fu_vtx_merge_tree.v
rtl/fu_vtx_merge.v
rtl/fu_vtx_peak.v
rtl/fu_vtx_reciprocal.v
rtl/fu_vtx_centroid.v
rtl/fu_vtx_out.v
rtl/fu_vtx_csr.v
rtl/fu_vtx_top.v
rtl/include/fu_vtx_defaults.vh
rtl/include/fu_vtx_fields.vh
rtl/include/fu_vtx_schedule.vh
rtl/include/fu_vtx_phase.vh
rtl/include/fu_vtx_csr_map.vh
dv/vtx/formal/fu_formal_vtx_bank.sv
