rtl/fe/dgn_fe_stream.sv
rtl/fe/dgn_fe.sv
