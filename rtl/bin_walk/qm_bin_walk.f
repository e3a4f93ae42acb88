rtl/bin_walk/qm_bin_walk_sign.v
rtl/bin_walk/qm_bin_walk_scan.v
rtl/bin_walk/qm_bin_walk_group.v
rtl/bin_walk/qm_bin_walk.v
