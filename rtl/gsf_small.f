-f rtl/gsf_units.f
rtl/top/gsf_top_small.v
