rtl/cpr/zr_cpr_metric.v
rtl/cpr/zr_cpr_search_sum.v
rtl/cpr/zr_cpr_search_group.v
rtl/cpr/zr_cpr_search.v
rtl/cpr/zr_cpr_unwrap.v
rtl/cpr/zr_cpr.v
