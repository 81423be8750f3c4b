rtl/cpr/zr_cpr_metric.v
rtl/cpr/zr_cpr_search.v
rtl/cpr/zr_cpr_unwrap.v
rtl/cpr/zr_cpr.v
