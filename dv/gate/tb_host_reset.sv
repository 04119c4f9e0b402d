// =============================================================================
// tb_host_reset.sv : host interface netlist from unknown state through reset
// =============================================================================

module tb_host_reset;

  import dgn_pkg::*;
  import dgn_reg_pkg::*;
  import dgn_tb_pkg::*;

  localparam int      CHANNELS       = 64;
  localparam int      STREAMS        = 4;
  localparam realtime CORE_HALF      = 1.5275;
  localparam realtime SAMPLE_DELAY   = 0.1;
  localparam int      RESET_CLOCKS   = 64;
  localparam int      SETTLE_CLOCKS  = 2000;
  localparam int      RESPONSE_LIMIT = 200;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic i_clk;
  logic i_rst_n;
  logic        i_axil_awvalid;
  logic        o_axil_awready;
  logic [19:0] i_axil_awaddr;
  logic        i_axil_wvalid;
  logic        o_axil_wready;
  logic [31:0] i_axil_wdata;
  logic [ 3:0] i_axil_wstrb;
  logic        o_axil_bvalid;
  logic        i_axil_bready;
  logic [ 1:0] o_axil_bresp;
  logic        i_axil_arvalid;
  logic        o_axil_arready;
  logic [19:0] i_axil_araddr;
  logic        o_axil_rvalid;
  logic        i_axil_rready;
  logic [31:0] o_axil_rdata;
  logic [ 1:0] o_axil_rresp;
  logic        o_axi_awvalid;
  logic        i_axi_awready;
  logic [ 3:0] o_axi_awid;
  logic [39:0] o_axi_awaddr;
  logic [ 7:0] o_axi_awlen;
  logic [ 2:0] o_axi_awsize;
  logic [ 1:0] o_axi_awburst;
  logic [ 3:0] o_axi_awcache;
  logic [ 2:0] o_axi_awprot;
  logic        o_axi_wvalid;
  logic        i_axi_wready;
  logic [63:0] o_axi_wdata;
  logic [ 7:0] o_axi_wstrb;
  logic        o_axi_wlast;
  logic        i_axi_bvalid;
  logic        o_axi_bready;
  logic [ 3:0] i_axi_bid;
  logic [ 1:0] i_axi_bresp;
  logic o_irq;
  logic        o_acq_reg_valid;
  logic        o_acq_reg_write;
  logic [11:0] o_acq_reg_addr;
  logic [31:0] o_acq_reg_wdata;
  logic [ 3:0] o_acq_reg_wstrb;
  logic [31:0] i_acq_reg_rdata;
  logic [ 1:0] i_acq_reg_resp;
  logic                      o_source;
  logic                      o_backpressure;
  stream_cfg_t [STREAMS-1:0] o_stream_cfg;
  blank_cfg_t  [STREAMS-1:0] o_blank_cfg;
  hist_cfg_t   [STREAMS-1:0] o_hist_cfg;
  tick_cfg_t                 o_tick_cfg;
  pps_cfg_t                  o_pps_cfg;
  sidx_t                     i_index;
  sidx_t                     i_offset;
  logic                      i_offset_valid;
  logic  [STREAMS-1:0]       i_gap_pulse;
  logic  [STREAMS-1:0]       i_stream_running;
  sidx_t [STREAMS-1:0]       i_stream_start_index;
  blk_t  [STREAMS-1:0]       i_wblock;
  logic  [STREAMS-1:0][31:0] i_blank_count;
  hist_t [STREAMS-1:0]       i_hist;
  logic  [STREAMS-1:0]       i_hist_done;
  sidx_t                     i_pps_index;
  logic  [       15:0]       i_pps_count;
  logic                      i_pps_issued;
  logic                      i_pps_missed;
  logic o_cmd_valid;
  logic i_cmd_ready;
  cmd_t o_cmd;
  logic                            i_cmd_refused;
  logic                            i_rb_valid;
  ch_t                             i_rb_channel;
  logic       [        15:0][31:0] i_rb_words;
  ch_status_t [CHANNELS-1:0]       i_ch_status;
  logic       [CHANNELS-1:0]       i_overrun_pulse;
  logic       [CHANNELS-1:0]       i_ch_lol;
  logic       [        47:0]       i_util_busy;
  logic       [        47:0]       i_util_elapsed;
  logic                            o_util_clear;
  sidx_t                           i_marked_index;
  logic       [        15:0]       i_marked_num;
  logic                            i_irq_overrun;
  logic                            i_irq_readback;
  logic                            i_lol_event;
  logic i_tb_rec_valid;
  logic o_tb_rec_ready;
  rec_t i_tb_rec;
  logic i_err_rec_valid;
  logic o_err_rec_ready;
  rec_t i_err_rec;
  logic i_sym_rec_valid;
  logic o_sym_rec_ready;
  rec_t i_sym_rec;
  logic i_acq_rec_valid;
  logic o_acq_rec_ready;
  rec_t i_acq_rec;
  logic i_acq_rec_cancel;
  logic i_acq_irq_event;
  logic                  o_cm_valid;
  logic                  i_cm_ready;
  logic                  o_cm_we;
  logic [CODEMEM_AW-1:0] o_cm_addr;
  logic [CODEMEM_DW-1:0] o_cm_wdata;
  logic                  i_cm_rvalid;
  logic [CODEMEM_DW-1:0] i_cm_rdata;

  // The wrapper checks every handshake output and o_irq after reset
  dgn_host u_dut (.*);

  initial begin
    i_clk = 1'b0;
    forever #(CORE_HALF) i_clk = !i_clk;
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite read
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge, and outputs are sampled shortly after
  // it, so no sample races the cells that switch at the rising edge.
  task automatic read(input logic [19:0] address, output logic [31:0] data, output logic [1:0] response);
    int clocks;
    @(negedge i_clk);
    i_axil_araddr  = address;
    i_axil_arvalid = 1'b1;
    clocks         = 0;
    #(SAMPLE_DELAY);
    while (o_axil_arready !== 1'b1 && clocks < RESPONSE_LIMIT) begin
      @(negedge i_clk);
      #(SAMPLE_DELAY);
      clocks++;
    end
    check(o_axil_arready === 1'b1, $sformatf("read address 0x%05h accepted", address));

    @(negedge i_clk);
    i_axil_arvalid = 1'b0;
    i_axil_rready  = 1'b1;
    #(SAMPLE_DELAY);
    while (o_axil_rvalid !== 1'b1 && clocks < RESPONSE_LIMIT) begin
      @(negedge i_clk);
      #(SAMPLE_DELAY);
      clocks++;
    end
    check(o_axil_rvalid === 1'b1, $sformatf("read of 0x%05h answered", address));
    data     = o_axil_rdata;
    response = o_axil_rresp;

    @(negedge i_clk);
    i_axil_rready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    logic [ 1:0] response;

    i_rst_n = 1'b0;
    i_axil_awvalid = '0;
    i_axil_awaddr = '0;
    i_axil_wvalid = '0;
    i_axil_wdata = '0;
    i_axil_wstrb = '0;
    i_axil_bready = '0;
    i_axil_arvalid = '0;
    i_axil_araddr = '0;
    i_axil_rready = '0;
    i_axi_awready = '0;
    i_axi_wready = '0;
    i_axi_bvalid = '0;
    i_axi_bid = '0;
    i_axi_bresp = '0;
    i_acq_reg_rdata = '0;
    i_acq_reg_resp = '0;
    i_index = '0;
    i_offset = '0;
    i_offset_valid = '0;
    i_gap_pulse = '0;
    i_stream_running = '0;
    i_stream_start_index = '0;
    i_wblock = '0;
    i_blank_count = '0;
    i_hist = '0;
    i_hist_done = '0;
    i_pps_index = '0;
    i_pps_count = '0;
    i_pps_issued = '0;
    i_pps_missed = '0;
    i_cmd_ready = '0;
    i_cmd_refused = '0;
    i_rb_valid = '0;
    i_rb_channel = '0;
    i_rb_words = '0;
    i_ch_status = '0;
    i_overrun_pulse = '0;
    i_ch_lol = '0;
    i_util_busy = '0;
    i_util_elapsed = '0;
    i_marked_index = '0;
    i_marked_num = '0;
    i_irq_overrun = '0;
    i_irq_readback = '0;
    i_lol_event = '0;
    i_tb_rec_valid = '0;
    i_tb_rec = '0;
    i_err_rec_valid = '0;
    i_err_rec = '0;
    i_sym_rec_valid = '0;
    i_sym_rec = '0;
    i_acq_rec_valid = '0;
    i_acq_rec = '0;
    i_acq_rec_cancel = '0;
    i_acq_irq_event = '0;
    i_cm_ready = '0;
    i_cm_rvalid = '0;
    i_cm_rdata = '0;

    repeat (RESET_CLOCKS) @(posedge i_clk);
    @(negedge i_clk);
    check({o_axil_awready, o_axil_wready, o_axil_arready, o_axi_awvalid, o_axi_wvalid} === 5'b0,
          "ports closed during reset");
    i_rst_n = 1'b1;

    repeat (SETTLE_CLOCKS) @(posedge i_clk);

    read(REG_ID, data, response);
    check(response === 2'b00, "ID read answered OKAY");
    check(data === ID_VALUE, $sformatf("ID reads 0x%08h, expected 0x%08h", data, ID_VALUE));

    repeat (100) @(posedge i_clk);
    finish("host_reset");
  end

endmodule
