rtl/fu_reset_sync.v
rtl/fu_ram_1r1w.v
rtl/fu_in_frame.v
rtl/fu_in_object.v
rtl/fu_in.v
rtl/fu_link_lane.v
rtl/fu_link_min_tree.v
rtl/fu_link_muon.v
rtl/fu_link.v
rtl/fu_esum_accumulate.v
rtl/fu_esum_tracker.v
rtl/fu_esum.v
rtl/fu_pv.v
rtl/fu_puppi_reciprocal.v
rtl/fu_puppi_log2.v
rtl/fu_puppi_pair.v
rtl/fu_puppi_weight.v
rtl/fu_puppi.v
rtl/fu_sort_block.v
rtl/fu_sort_fetch.v
rtl/fu_sort.v
rtl/fu_out.v
rtl/fu_csr_mode_fields.v
rtl/fu_csr.v
rtl/fu_top.v
