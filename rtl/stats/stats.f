rtl/stats/tq_stats_log.sv
rtl/stats/tq_stats.sv
