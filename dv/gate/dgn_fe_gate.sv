// =============================================================================
// dgn_fe_gate.sv : front end netlist with unknown-output checks
// =============================================================================

// Stands in for dgn_fe around its netlist, which has lost the parameters
module dgn_fe
  import dgn_pkg::*;
#(
    parameter int STREAMS     = 4,
    parameter int SAMPLE_BITS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sclk,
    input logic i_srst_n,

    input logic                                i_rf_valid,
    input logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_rf_i,
    input logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_rf_q,

    input  logic                                i_pb_valid,
    output logic                                o_pb_ready,
    input  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_pb_i,
    input  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_pb_q,

    input logic                      i_source,
    input logic                      i_backpressure,
    input stream_cfg_t [STREAMS-1:0] i_stream_cfg,
    input blank_cfg_t  [STREAMS-1:0] i_blank_cfg,
    input hist_cfg_t   [STREAMS-1:0] i_hist_cfg,
    input logic        [STREAMS-1:0] i_stream_hold,

    output logic   [STREAMS-1:0] o_sample_valid,
    output cplx4_t [STREAMS-1:0] o_sample,
    output logic   [STREAMS-1:0] o_stream_start_pulse,
    output logic   [STREAMS-1:0] o_stream_stop_pulse,
    output logic   [STREAMS-1:0] o_stream_running,
    output sidx_t  [STREAMS-1:0] o_stream_start_index,

    output logic  [STREAMS-1:0][31:0] o_blank_count,
    output hist_t [STREAMS-1:0]       o_hist,
    output logic  [STREAMS-1:0]       o_hist_done,

    output logic                o_index_valid,
    output sidx_t               o_index,
    output sidx_t               o_instant_count,
    output sidx_t               o_offset,
    output logic                o_offset_valid,
    output logic                o_offset_pulse,
    output logic  [STREAMS-1:0] o_gap_pulse,

    output logic  o_rf_write,
    output sidx_t o_rf_index,
    output logic  o_rf_core_up
);

  localparam int NETLIST_STREAMS = 4;
  localparam int NETLIST_SAMPLE_BITS = 4;

  initial begin
    if (STREAMS != NETLIST_STREAMS || SAMPLE_BITS != NETLIST_SAMPLE_BITS) begin
      $fatal(1, "dgn_fe netlist has %0d streams of %0d bits, the instance asks for %0d and %0d",
             NETLIST_STREAMS, NETLIST_SAMPLE_BITS, STREAMS, SAMPLE_BITS);
    end
  end

  dgn_fe_netlist u_netlist (.*);

`ifndef VERILATOR
  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------
  // Each domain is checked after its own reset, at the falling edge of its
  // clock
  import dgn_tb_pkg::*;

  logic core_out_of_reset;
  logic sample_out_of_reset;

  // $isunknown of a concatenation is wrong in Icarus Verilog 13
  function automatic bit known(input logic [4095:0] value);
    return (^value) !== 1'bx;
  endfunction

  initial begin
    core_out_of_reset   = 1'b0;
    sample_out_of_reset = 1'b0;
  end

  always @(posedge i_clk) begin
    core_out_of_reset <= (i_rst_n === 1'b1);
  end

  always @(posedge i_sclk) begin
    sample_out_of_reset <= (i_srst_n === 1'b1);
  end

  always @(negedge i_clk) begin
    if (core_out_of_reset && i_rst_n === 1'b1) begin
      check(known({o_pb_ready, o_sample_valid, o_stream_start_pulse, o_stream_stop_pulse,
                   o_stream_running, o_hist_done, o_index_valid, o_offset_valid,
                   o_offset_pulse, o_gap_pulse}), "core outputs known after reset");
      if (|o_sample_valid) begin
        check(known(o_sample), "valid samples known");
      end
    end
  end

  always @(negedge i_sclk) begin
    if (sample_out_of_reset && i_srst_n === 1'b1) begin
      check(known({o_rf_write, o_rf_core_up}), "sample outputs known after reset");
    end
  end
`endif

endmodule
