rtl/fu_reset_sync.v
rtl/fu_ram_1r1w.v
rtl/fu_jet_in_frame.v
rtl/fu_jet_in_newest.v
rtl/fu_jet_in_match.v
rtl/fu_jet_in_keep.v
rtl/fu_jet_in.v
rtl/fu_jet_store.v
rtl/fu_jet_cone.v
rtl/fu_jet_seed_node.v
rtl/fu_jet_seed_tree.v
rtl/fu_jet_seed.v
rtl/fu_jet_trig_table.v
rtl/fu_jet_cluster_read.v
rtl/fu_jet_cluster_lane.v
rtl/fu_jet_cluster_jets.v
rtl/fu_jet_cluster_vector.v
rtl/fu_jet_cluster.v
rtl/fu_jet_sums_cordic.v
rtl/fu_jet_sums.v
rtl/fu_jet_out.v
rtl/fu_jet_csr.v
rtl/fu_jet_top.v
