rtl/loop/dgn_loop_pkg.sv
rtl/loop/dgn_loop_mac.sv
rtl/loop/dgn_loop_div.sv
rtl/loop/dgn_loop_cordic.sv
rtl/loop/dgn_loop_coef.sv
rtl/loop/dgn_loop_disc.sv
rtl/loop/dgn_loop_core.sv
rtl/loop/dgn_loop.sv
