rtl/ring/dgn_ring_writer.sv
rtl/ring/dgn_ring_reader.sv
rtl/ring/dgn_ring.sv
