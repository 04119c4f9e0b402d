// =============================================================================
// tb_top_gate.sv : dgn_top netlist from unknown state through reset
// =============================================================================

module tb_top_gate;

  import dgn_reg_pkg::*;
  import dgn_tb_pkg::*;

  // Build of the netlist
  parameter int CHANNELS    = 64;
  parameter int STREAMS     = 4;
  parameter int SAMPLE_BITS = 4;
  parameter int FFT_MAX     = 8192;

  localparam realtime CORE_HALF      = 1.5275;
  localparam realtime SAMPLE_HALF    = 6.1095;
  localparam realtime SAMPLE_DELAY   = 0.1;
  localparam int      RESET_SAMPLES  = 16;
  localparam int      SETTLE_CLOCKS  = 2000;
  localparam int      RESPONSE_LIMIT = 200;

  localparam logic [31:0] PARAMS_EXPECTED = {
    12'd0, 4'($clog2(FFT_MAX)), 1'b0, 3'(SAMPLE_BITS), 1'b0, 3'(STREAMS), 8'(CHANNELS)
  };

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic                                i_clk;
  logic                                i_rst_n;
  logic                                i_sclk;
  logic                                i_srst_n;
  logic                                i_rf_valid;
  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_rf_i;
  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_rf_q;
  logic                                o_pps;
  logic                                i_pb_valid;
  logic                                o_pb_ready;
  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_pb_i;
  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_pb_q;
  logic                                i_axil_awvalid;
  logic                                o_axil_awready;
  logic [                        19:0] i_axil_awaddr;
  logic                                i_axil_wvalid;
  logic                                o_axil_wready;
  logic [                        31:0] i_axil_wdata;
  logic [                         3:0] i_axil_wstrb;
  logic                                o_axil_bvalid;
  logic                                i_axil_bready;
  logic [                         1:0] o_axil_bresp;
  logic                                i_axil_arvalid;
  logic                                o_axil_arready;
  logic [                        19:0] i_axil_araddr;
  logic                                o_axil_rvalid;
  logic                                i_axil_rready;
  logic [                        31:0] o_axil_rdata;
  logic [                         1:0] o_axil_rresp;
  logic                                o_axi_awvalid;
  logic                                i_axi_awready;
  logic [                         3:0] o_axi_awid;
  logic [                        39:0] o_axi_awaddr;
  logic [                         7:0] o_axi_awlen;
  logic [                         2:0] o_axi_awsize;
  logic [                         1:0] o_axi_awburst;
  logic [                         3:0] o_axi_awcache;
  logic [                         2:0] o_axi_awprot;
  logic                                o_axi_wvalid;
  logic                                i_axi_wready;
  logic [                        63:0] o_axi_wdata;
  logic [                         7:0] o_axi_wstrb;
  logic                                o_axi_wlast;
  logic                                i_axi_bvalid;
  logic                                o_axi_bready;
  logic [                         3:0] i_axi_bid;
  logic [                         1:0] i_axi_bresp;
  logic                                o_irq;

  dgn_top u_top (.*);

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  initial begin
    i_clk = 1'b0;
    forever #(CORE_HALF) i_clk = !i_clk;
  end

  initial begin
    i_sclk = 1'b0;
    forever #(SAMPLE_HALF) i_sclk = !i_sclk;
  end

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------
  // $isunknown of a concatenation is wrong in Icarus Verilog 13
  function automatic bit known(input logic [1023:0] value);
    return (^value) !== 1'bx;
  endfunction

  logic core_out_of_reset;
  logic sample_out_of_reset;
  int   core_checks;
  int   sample_checks;

  initial begin
    core_out_of_reset   = 1'b0;
    sample_out_of_reset = 1'b0;
    core_checks         = 0;
    sample_checks       = 0;
  end

  always @(posedge i_clk) core_out_of_reset <= (i_rst_n === 1'b1);
  always @(posedge i_sclk) sample_out_of_reset <= (i_srst_n === 1'b1);

  always @(negedge i_clk) begin
    if (core_out_of_reset && i_rst_n === 1'b1) begin
      core_checks++;
      check(known({o_pb_ready, o_axil_awready, o_axil_wready, o_axil_bvalid, o_axil_arready,
                   o_axil_rvalid, o_axi_awvalid, o_axi_wvalid, o_axi_bready, o_irq}),
            "core control outputs known after reset");
      if (o_axil_rvalid === 1'b1) begin
        check(known({o_axil_rdata, o_axil_rresp}), "read data known while valid");
      end
    end
  end

  always @(negedge i_sclk) begin
    if (sample_out_of_reset && i_srst_n === 1'b1) begin
      sample_checks++;
      check(known(o_pps), "o_pps known after reset");
    end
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

    i_rst_n        = 1'b0;
    i_srst_n       = 1'b0;
    i_rf_valid     = 1'b0;
    i_rf_i         = '0;
    i_rf_q         = '0;
    i_pb_valid     = 1'b0;
    i_pb_i         = '0;
    i_pb_q         = '0;
    i_axil_awvalid = 1'b0;
    i_axil_awaddr  = '0;
    i_axil_wvalid  = 1'b0;
    i_axil_wdata   = '0;
    i_axil_wstrb   = '0;
    i_axil_bready  = 1'b0;
    i_axil_arvalid = 1'b0;
    i_axil_araddr  = '0;
    i_axil_rready  = 1'b0;
    i_axi_awready  = 1'b0;
    i_axi_wready   = 1'b0;
    i_axi_bvalid   = 1'b0;
    i_axi_bid      = '0;
    i_axi_bresp    = '0;

    // Both resets together for twice the eight sample clocks of the specification
    repeat (RESET_SAMPLES) @(posedge i_sclk);
    @(negedge i_clk);
    check({o_pb_ready, o_axil_awready, o_axil_wready, o_axil_arready, o_axi_awvalid, o_axi_wvalid}
          === 6'b0, "ports closed during core reset");
    @(negedge i_sclk);
    i_srst_n = 1'b1;
    @(negedge i_clk);
    i_rst_n = 1'b1;

    repeat (SETTLE_CLOCKS) @(posedge i_clk);

    read(REG_ID, data, response);
    check(response === 2'b00, "ID read answered OKAY");
    check(data === ID_VALUE, $sformatf("ID reads 0x%08h, expected 0x%08h", data, ID_VALUE));
    read(REG_PARAMS, data, response);
    check(response === 2'b00, "PARAMS read answered OKAY");
    check(data === PARAMS_EXPECTED, $sformatf("PARAMS reads 0x%08h, expected 0x%08h", data,
                                              PARAMS_EXPECTED));

    repeat (100) @(posedge i_clk);
    $display("top_gate_reset: outputs checked on %0d core and %0d sample clocks after reset",
             core_checks, sample_checks);
    check(core_checks > SETTLE_CLOCKS && sample_checks > SETTLE_CLOCKS / 8, "outputs checked after reset");
    finish("top_gate_reset");
  end

endmodule
