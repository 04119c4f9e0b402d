rtl/host/dgn_host_pkg.sv
rtl/host/dgn_host_axil.sv
rtl/host/dgn_host_regs.sv
rtl/host/dgn_host_cmwin.sv
rtl/host/dgn_host_cmdq.sv
rtl/host/dgn_host_ring.sv
rtl/host/dgn_host_dma.sv
rtl/host/dgn_host_irq.sv
rtl/host/dgn_host.sv
