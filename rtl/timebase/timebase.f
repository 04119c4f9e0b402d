rtl/timebase/dgn_timebase.sv
