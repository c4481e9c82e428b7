-f rtl/csw_hist.f
rtl/csw_hist_small.v
