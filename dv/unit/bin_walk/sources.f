rtl/common/qm_ram_1r1w.v
rtl/common/qm_csa_sum9.v
rtl/setup/qm_setup_mac.v
rtl/setup/qm_setup_edge_mac.v
rtl/setup/qm_setup_srt.v
rtl/setup/qm_setup_div.v
rtl/setup/qm_setup_plane.v
rtl/setup/qm_setup.v
rtl/bin_walk/qm_bin_walk_sign.v
rtl/bin_walk/qm_bin_walk_scan.v
rtl/bin_walk/qm_bin_walk_group.v
rtl/bin_walk/qm_bin_walk.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_setup_sva.sv
dv/sva/qm_setup_bind.sv
dv/sva/qm_bin_walk_sva.sv
dv/sva/qm_bin_walk_bind.sv
dv/sva/qm_fifo_count_sva.sv
dv/sva/qm_bin_walk_port_bind.sv
dv/unit/bin_walk/qm_bin_walk_tb_top.sv
