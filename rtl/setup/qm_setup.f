rtl/setup/qm_setup_mac.v
rtl/setup/qm_setup_edge_mac.v
rtl/setup/qm_setup_srt.v
rtl/setup/qm_setup_div.v
rtl/setup/qm_setup_plane.v
rtl/setup/qm_setup.v
