+incdir+rtl/include
rtl/stats/flo_stats_lane.v
rtl/stats/flo_stats_hist.v
rtl/stats/flo_stats.v
