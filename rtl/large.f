-f rtl/csw_hist.f
rtl/csw_hist_large.v
