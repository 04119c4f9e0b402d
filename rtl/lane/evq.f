rtl/lane/dgn_evq.sv
