-f rtl/common.f
rtl/time/olt_time_pkg.sv
rtl/time/olt_time_seq.sv
rtl/time/olt_pps.sv
rtl/time/olt_time_mark.sv
rtl/time/olt_time.sv
