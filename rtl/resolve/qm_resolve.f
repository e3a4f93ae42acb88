rtl/resolve/qm_resolve_filter_row.v
rtl/resolve/qm_resolve_filter.v
rtl/resolve/qm_resolve_prep.v
rtl/resolve/qm_resolve_copy.v
rtl/resolve/qm_resolve_store.v
rtl/resolve/qm_resolve.v
