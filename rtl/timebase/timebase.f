swr_timebase_csadd.sv
swr_timebase_counter.sv
swr_timebase_stamp.sv
swr_timebase_toa.sv
swr_timebase_ftab.sv
swr_timebase_cal.sv
swr_timebase.sv
