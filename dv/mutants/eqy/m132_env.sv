// =============================================================================
// m132_env.sv : time base whose channels keep their stream while active
// =============================================================================

// A channel's stream changes only while the channel is stopped, so a channel
// that was active in the last clock sees the stream it had then.
module m132_env
  import dgn_pkg::*;
#(
    parameter int CHANNELS = 4,
    parameter int STREAMS  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input tick_cfg_t i_tick_cfg,

    input logic  i_index_valid,
    input sidx_t i_index,

    output sidx_t        o_next_tick_index,
    output logic  [15:0] o_next_tick_num,

    input logic    [CHANNELS-1:0] i_active,
    input stream_t [CHANNELS-1:0] i_ch_stream_free,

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

  // ---------------------------------------------------------------------------
  // Stream held while active
  // ---------------------------------------------------------------------------
  logic    [CHANNELS-1:0] active_r;
  stream_t [CHANNELS-1:0] stream_r;
  stream_t [CHANNELS-1:0] ch_stream;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ch_stream[c] = active_r[c] ? stream_r[c] : i_ch_stream_free[c];
    end
  end

  always_ff @(posedge i_clk) begin
    active_r <= i_active;
    stream_r <= ch_stream;
  end

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  dgn_timebase #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) u_timebase (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tick_cfg          (i_tick_cfg),
      .i_index_valid       (i_index_valid),
      .i_index             (i_index),
      .o_next_tick_index   (o_next_tick_index),
      .o_next_tick_num     (o_next_tick_num),
      .i_active            (i_active),
      .i_ch_stream         (ch_stream),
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

endmodule
