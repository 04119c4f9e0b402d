// =============================================================================
// dgn_timebase_gate.sv : time base netlist with unknown-output checks
// =============================================================================

// Stands in for dgn_timebase in the unit testbench. The netlist has lost the
// parameters, so the testbench must ask for the sizes it was built with.
module dgn_timebase
  import dgn_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int STREAMS  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input tick_cfg_t i_tick_cfg,

    input logic  i_index_valid,
    input sidx_t i_index,

    output sidx_t        o_next_tick_index,
    output logic  [15:0] o_next_tick_num,
    output logic  [31:0] o_tick_period,

    input logic    [CHANNELS-1:0] i_active,
    input stream_t [CHANNELS-1:0] i_ch_stream,

    input logic  [STREAMS-1:0]      i_stream_running,
    input sidx_t [STREAMS-1:0]      i_stream_start_index,
    input logic  [STREAMS-1:0][1:0] i_stream_decim,
    input blk_t  [STREAMS-1:0]      i_wblock,

    input logic i_tick_push,
    input ch_t  i_tick_push_channel,

    input  logic        i_tick_valid,
    output logic        o_tick_ready,
    input  lock_event_t i_tick,

    output logic o_rec_valid,
    input  logic i_rec_ready,
    output rec_t o_rec,

    output sidx_t        o_marked_index,
    output logic  [15:0] o_marked_num
);

  localparam int NETLIST_CHANNELS = 64;
  localparam int NETLIST_STREAMS = 4;

  initial begin
    if (CHANNELS != NETLIST_CHANNELS || STREAMS != NETLIST_STREAMS) begin
      $fatal(1, "dgn_timebase netlist has %0d channels and %0d streams, testbench asks for %0d and %0d",
             NETLIST_CHANNELS, NETLIST_STREAMS, CHANNELS, STREAMS);
    end
  end

  dgn_timebase_netlist u_netlist (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tick_cfg          (i_tick_cfg),
      .i_index_valid       (i_index_valid),
      .i_index             (i_index),
      .o_next_tick_index   (o_next_tick_index),
      .o_next_tick_num     (o_next_tick_num),
      .o_tick_period       (o_tick_period),
      .i_active            (i_active),
      .i_ch_stream         (i_ch_stream),
      .i_stream_running    (i_stream_running),
      .i_stream_start_index(i_stream_start_index),
      .i_stream_decim      (i_stream_decim),
      .i_wblock            (i_wblock),
      .i_tick_push         (i_tick_push),
      .i_tick_push_channel (i_tick_push_channel),
      .i_tick_valid        (i_tick_valid),
      .o_tick_ready        (o_tick_ready),
      .i_tick              (i_tick),
      .o_rec_valid         (o_rec_valid),
      .i_rec_ready         (i_rec_ready),
      .o_rec               (o_rec),
      .o_marked_index      (o_marked_index),
      .o_marked_num        (o_marked_num)
  );

`ifndef VERILATOR
  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------
  // Every flop starts unknown. From the first edge after reset is released,
  // the outputs are checked at every falling edge, away from the rising edge
  // where the cells switch. The record register has no reset, so the record
  // is checked while it is valid and its unknown cycles are only counted.
  import dgn_tb_pkg::*;

  logic out_of_reset;
  int   unknown_record_cycles;

  // $isunknown of a concatenation is wrong in Icarus Verilog 13
  function automatic bit known(input logic [1023:0] value);
    return (^value) !== 1'bx;
  endfunction

  initial begin
    out_of_reset          = 1'b0;
    unknown_record_cycles = 0;
  end

  always @(posedge i_clk) begin
    out_of_reset <= (i_rst_n === 1'b1);
  end

  always @(negedge i_clk) begin
    if (out_of_reset && i_rst_n === 1'b1) begin
      check(known({o_tick_ready, o_rec_valid}), "handshake outputs known after reset");
      check(known({o_next_tick_index, o_next_tick_num, o_tick_period, o_marked_index, o_marked_num}),
            "tick outputs known after reset");
      if (o_rec_valid) begin
        check(known(o_rec), "valid record known");
      end else if (!known(o_rec)) begin
        unknown_record_cycles++;
      end
    end
  end

  final begin
    $display("gate: record unknown while not valid on %0d cycles", unknown_record_cycles);
  end
`endif

endmodule
