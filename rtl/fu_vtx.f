rtl/fu_reset_sync.v
rtl/fu_ram_1r1w.v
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
