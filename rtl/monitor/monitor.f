rtl/monitor/smn_monitor_delay.sv
rtl/monitor/smn_monitor_errors.sv
rtl/monitor/smn_monitor_counts.sv
rtl/monitor/smn_monitor_flush.sv
rtl/monitor/smn_monitor.sv
