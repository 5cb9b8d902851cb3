-f rtl/gsf_units.f
rtl/top/gsf_top_large.v
