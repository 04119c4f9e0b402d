// =============================================================================
// dgn_host_gate.sv : host interface netlist with unknown-output checks
// =============================================================================

// Stands in for dgn_host around its netlist, which has lost the parameters
module dgn_host
  import dgn_pkg::*;
  import dgn_reg_pkg::*;
  import dgn_host_pkg::*;
#(
    parameter int CHANNELS    = 64,
    parameter int STREAMS     = 4,
    parameter int SAMPLE_BITS = 4,
    parameter int FFT_MAX     = 8192
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [19:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [19:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    output logic        o_axi_awvalid,
    input  logic        i_axi_awready,
    output logic [ 3:0] o_axi_awid,
    output logic [39:0] o_axi_awaddr,
    output logic [ 7:0] o_axi_awlen,
    output logic [ 2:0] o_axi_awsize,
    output logic [ 1:0] o_axi_awburst,
    output logic [ 3:0] o_axi_awcache,
    output logic [ 2:0] o_axi_awprot,
    output logic        o_axi_wvalid,
    input  logic        i_axi_wready,
    output logic [63:0] o_axi_wdata,
    output logic [ 7:0] o_axi_wstrb,
    output logic        o_axi_wlast,
    input  logic        i_axi_bvalid,
    output logic        o_axi_bready,
    input  logic [ 3:0] i_axi_bid,
    input  logic [ 1:0] i_axi_bresp,

    output logic o_irq,

    output logic        o_acq_reg_valid,
    output logic        o_acq_reg_write,
    output logic [11:0] o_acq_reg_addr,
    output logic [31:0] o_acq_reg_wdata,
    output logic [ 3:0] o_acq_reg_wstrb,
    input  logic [31:0] i_acq_reg_rdata,
    input  logic [ 1:0] i_acq_reg_resp,

    output logic                      o_source,
    output logic                      o_backpressure,
    output stream_cfg_t [STREAMS-1:0] o_stream_cfg,
    output blank_cfg_t  [STREAMS-1:0] o_blank_cfg,
    output hist_cfg_t   [STREAMS-1:0] o_hist_cfg,
    output tick_cfg_t                 o_tick_cfg,
    output pps_cfg_t                  o_pps_cfg,

    input sidx_t                     i_index,
    input sidx_t                     i_offset,
    input logic                      i_offset_valid,
    input logic  [STREAMS-1:0]       i_gap_pulse,
    input logic  [STREAMS-1:0]       i_stream_running,
    input sidx_t [STREAMS-1:0]       i_stream_start_index,
    input blk_t  [STREAMS-1:0]       i_wblock,
    input logic  [STREAMS-1:0][31:0] i_blank_count,
    input hist_t [STREAMS-1:0]       i_hist,
    input logic  [STREAMS-1:0]       i_hist_done,
    input sidx_t                     i_pps_index,
    input logic  [       15:0]       i_pps_count,
    input logic                      i_pps_issued,
    input logic                      i_pps_missed,

    output logic o_cmd_valid,
    input  logic i_cmd_ready,
    output cmd_t o_cmd,

    input  logic                            i_cmd_refused,
    input  logic                            i_rb_valid,
    input  ch_t                             i_rb_channel,
    input  logic       [        15:0][31:0] i_rb_words,
    input  ch_status_t [CHANNELS-1:0]       i_ch_status,
    input  logic       [CHANNELS-1:0]       i_overrun_pulse,
    input  logic       [CHANNELS-1:0]       i_ch_lol,
    input  logic       [        47:0]       i_util_busy,
    input  logic       [        47:0]       i_util_elapsed,
    output logic                            o_util_clear,
    input  sidx_t                           i_marked_index,
    input  logic       [        15:0]       i_marked_num,
    input  logic                            i_irq_overrun,
    input  logic                            i_irq_readback,
    input  logic                            i_lol_event,

    input  logic i_tb_rec_valid,
    output logic o_tb_rec_ready,
    input  rec_t i_tb_rec,
    input  logic i_err_rec_valid,
    output logic o_err_rec_ready,
    input  rec_t i_err_rec,

    input  logic i_sym_rec_valid,
    output logic o_sym_rec_ready,
    input  rec_t i_sym_rec,

    input  logic i_acq_rec_valid,
    output logic o_acq_rec_ready,
    input  rec_t i_acq_rec,
    input  logic i_acq_rec_cancel,
    input  logic i_acq_irq_event,

    output logic                  o_cm_valid,
    input  logic                  i_cm_ready,
    output logic                  o_cm_we,
    output logic [CODEMEM_AW-1:0] o_cm_addr,
    output logic [CODEMEM_DW-1:0] o_cm_wdata,
    input  logic                  i_cm_rvalid,
    input  logic [CODEMEM_DW-1:0] i_cm_rdata
);

  localparam int NETLIST_CHANNELS = 64;
  localparam int NETLIST_STREAMS = 4;
  localparam int NETLIST_SAMPLE_BITS = 4;
  localparam int NETLIST_FFT_MAX = 8192;

  initial begin
    if (CHANNELS != NETLIST_CHANNELS || STREAMS != NETLIST_STREAMS
        || SAMPLE_BITS != NETLIST_SAMPLE_BITS || FFT_MAX != NETLIST_FFT_MAX) begin
      $fatal(1, "dgn_host netlist is built for %0d %0d %0d %0d, the instance asks for %0d %0d %0d %0d",
             NETLIST_CHANNELS, NETLIST_STREAMS, NETLIST_SAMPLE_BITS, NETLIST_FFT_MAX,
             CHANNELS, STREAMS, SAMPLE_BITS, FFT_MAX);
    end
  end

  dgn_host_netlist u_netlist (.*);

`ifndef VERILATOR
  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------
  import dgn_tb_pkg::*;

  logic out_of_reset;

  // $isunknown of a concatenation is wrong in Icarus Verilog 13
  function automatic bit known(input logic [4095:0] value);
    return (^value) !== 1'bx;
  endfunction

  initial out_of_reset = 1'b0;

  always @(posedge i_clk) begin
    out_of_reset <= (i_rst_n === 1'b1);
  end

  always @(negedge i_clk) begin
    if (out_of_reset && i_rst_n === 1'b1) begin
      check(known({o_axil_awready, o_axil_wready, o_axil_bvalid, o_axil_arready, o_axil_rvalid,
                   o_axi_awvalid, o_axi_wvalid, o_axi_bready, o_irq, o_acq_reg_valid,
                   o_cmd_valid, o_util_clear, o_tb_rec_ready, o_err_rec_ready,
                   o_sym_rec_ready, o_acq_rec_ready, o_cm_valid}),
            "handshake outputs known after reset");
      if (o_axil_rvalid) begin
        check(known({o_axil_rdata, o_axil_rresp}), "read data known");
      end
      if (o_cmd_valid) begin
        check(known(o_cmd), "command known");
      end
    end
  end
`endif

endmodule
