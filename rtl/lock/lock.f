rtl/lock/dgn_lock_table_pkg.sv
rtl/lock/dgn_lock_pkg.sv
rtl/lock/dgn_lock_search.sv
rtl/lock/dgn_lock_cn0.sv
rtl/lock/dgn_lock_sym.sv
rtl/lock/dgn_lock_ind.sv
rtl/lock/dgn_lock_sync.sv
rtl/lock/dgn_lock_fix.sv
rtl/lock/dgn_lock.sv
