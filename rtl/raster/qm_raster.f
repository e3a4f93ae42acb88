rtl/raster/qm_raster_prim.v
rtl/raster/qm_raster_hiz.v
rtl/raster/qm_raster_walk.v
rtl/raster/qm_raster_term.v
rtl/raster/qm_raster_edge.v
rtl/raster/qm_raster_sample.v
rtl/raster/qm_raster_stamp.v
rtl/raster/qm_raster.v
