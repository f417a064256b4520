[gold]
read -sv @GOLD@/rtl/stats/flo_stats_hist.v
chparam -set PORTS 2 -set CLASSES 1 flo_stats_hist
prep -top flo_stats_hist

[gate]
read -sv @GATE@/rtl/stats/flo_stats_hist.v
chparam -set PORTS 2 -set CLASSES 1 flo_stats_hist
prep -top flo_stats_hist

[strategy sat]
use sat
depth 1

[collect *]
group *
