+incdir+rtl/include
rtl/stats/flo_stats_lane.v
rtl/stats/flo_stats_sum.v
rtl/stats/flo_stats_popcount.v
rtl/stats/flo_stats_ecc.v
rtl/stats/flo_stats_hist.v
rtl/stats/flo_stats.v
