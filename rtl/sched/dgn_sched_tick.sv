// =============================================================================
// dgn_sched_tick.sv : next tick derivation and tick set membership
// =============================================================================

module dgn_sched_tick
  import dgn_pkg::*;
  import dgn_sched_pkg::*;
#(
    parameter  int CHANNELS = 64,
    parameter  int STREAMS  = 4,
    localparam int INDEX_W  = $clog2(CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Channel state
    input logic    [CHANNELS-1:0] i_active,
    input logic    [CHANNELS-1:0] i_in_flight,
    input stream_t [CHANNELS-1:0] i_stream,
    input blk_t    [CHANNELS-1:0] i_next_block,
    input logic                   i_start,
    input logic    [ INDEX_W-1:0] i_start_index,
    input logic                   i_take,
    input logic    [ INDEX_W-1:0] i_take_index,

    // Streams and time base
    input logic  [STREAMS-1:0]      i_stream_running,
    input sidx_t [STREAMS-1:0]      i_stream_start_index,
    input logic  [STREAMS-1:0][1:0] i_stream_decim,
    input sidx_t                    i_next_tick_index,
    input logic  [       15:0]      i_next_tick_num,
    input logic                     i_tick_enable,
    input logic  [       31:0]      i_tick_period,

    // Derived ticks
    output logic       [CHANNELS-1:0] o_derived,
    output logic       [CHANNELS-1:0] o_fresh,
    output logic       [CHANNELS-1:0] o_member,
    output logic                      o_write,
    output logic       [ INDEX_W-1:0] o_write_index,
    output tick_slot_t                o_write_tick
);

  localparam int BLOCK_SHIFT = 10;

  typedef logic [INDEX_W-1:0] index_t;

  // ===========================================================================
  // Events that derive ticks again
  // ===========================================================================
  logic                tick_enable_r;
  logic [ STREAMS-1:0] running_r;
  logic                enable_rise;
  logic [ STREAMS-1:0] stream_rise;
  logic [CHANNELS-1:0] restarted;
  logic                kill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_enable_r <= 1'b0;
      running_r     <= '0;
    end else begin
      tick_enable_r <= i_tick_enable;
      running_r     <= i_stream_running;
    end
  end

  assign enable_rise = i_tick_enable && !tick_enable_r;
  assign stream_rise = i_stream_running & ~running_r;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      restarted[c] = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (32'(i_stream[c]) == s && stream_rise[s]) begin
          restarted[c] = 1'b1;
        end
      end
    end
  end

  // A derivation in the pipe may hold a start index, period or next tick
  // from before the event, so the pipe is emptied and its channels picked
  // again.
  assign kill = enable_rise || (stream_rise != '0);

  // ===========================================================================
  // Pick
  // ===========================================================================
  logic   [CHANNELS-1:0] joined_r;
  logic   [CHANNELS-1:0] skip_r;
  logic   [CHANNELS-1:0] fresh_r;
  logic   [CHANNELS-1:0] need;
  logic   [CHANNELS-1:0] busy;
  logic   [CHANNELS-1:0] grant;
  index_t                grant_index;

  logic                  s1_valid_r;
  index_t                s1_index_r;
  logic                  s2_valid_r;
  index_t                s2_index_r;
  logic                  s3_valid_r;
  index_t                s3_index_r;
  logic                  s4_valid_r;
  index_t                s4_index_r;

  assign need = i_active & ~joined_r & ~i_in_flight & ~busy;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      busy[c] = (s1_valid_r && 32'(s1_index_r) == c) || (s2_valid_r && 32'(s2_index_r) == c) ||
                (s3_valid_r && 32'(s3_index_r) == c);
    end
  end

  dgn_rr_arb #(
      .N(CHANNELS)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (need),
      .i_advance    (1'b1),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  // ===========================================================================
  // Stream values and start sample
  // ===========================================================================
  stream_t            s1_stream;
  sidx_t              s1_n0;
  logic    [     1:0] s1_decim;
  logic               s1_running;
  blk_t               s2_block_r;
  sidx_t              s2_n0_r;
  logic    [SIDX_W:0] s2_base_r;
  logic    [     1:0] s2_decim_r;
  logic               s2_running_r;

  assign s1_stream = i_stream[s1_index_r];

  always_comb begin
    s1_n0      = '0;
    s1_decim   = '0;
    s1_running = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      if (32'(s1_stream) == s) begin
        s1_n0      = i_stream_start_index[s];
        s1_decim   = i_stream_decim[s];
        s1_running = i_stream_running[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s2_block_r   <= i_next_block[s1_index_r];
    s2_n0_r      <= s1_n0;
    s2_base_r    <= {1'b0, s1_n0} - (SIDX_W + 1)'(i_tick_period);
    s2_decim_r   <= s1_decim;
    s2_running_r <= s1_running;
  end

  // First input sample of the next block, and the same less one period,
  // below which the next tick is too early to decide
  sidx_t            s3_first_r;
  logic  [SIDX_W:0] s3_early_r;
  sidx_t            s3_n0_r;
  logic  [     1:0] s3_decim_r;
  logic             s3_running_r;
  sidx_t            block_offset;

  assign block_offset = sidx_t'(s2_block_r) << (BLOCK_SHIFT + int'(s2_decim_r));

  always_ff @(posedge i_clk) begin
    s3_first_r   <= s2_n0_r + block_offset;
    s3_early_r   <= s2_base_r + (SIDX_W + 1)'(block_offset);
    s3_n0_r      <= s2_n0_r;
    s3_decim_r   <= s2_decim_r;
    s3_running_r <= s2_running_r;
  end

  // ===========================================================================
  // Commit
  // ===========================================================================
  // The channel joins the sets from the clock after the commit. A tick that
  // arrives in the commit clock is therefore left out, and the next tick
  // number moving on by the following clock makes the derived tick the one
  // after it.
  logic tick_on;
  logic behind;
  logic early;
  logic commit;

  assign tick_on = i_tick_enable && s3_running_r;
  assign behind  = i_next_tick_index < s3_first_r;
  assign early   = !s3_early_r[SIDX_W] && (i_next_tick_index < s3_early_r[SIDX_W-1:0]);
  assign commit  = s3_valid_r && !kill && i_active[s3_index_r] && !(tick_on && early);

  logic         s4_on_r;
  logic         s4_behind_r;
  sidx_t        s4_tick_r;
  logic  [15:0] s4_num_r;
  logic  [31:0] s4_period_r;
  sidx_t        s4_n0_r;
  logic  [ 1:0] s4_decim_r;

  always_ff @(posedge i_clk) begin
    s4_on_r     <= tick_on;
    s4_behind_r <= behind;
    s4_tick_r   <= i_next_tick_index;
    s4_num_r    <= i_next_tick_num;
    s4_period_r <= i_tick_period;
    s4_n0_r     <= s3_n0_r;
    s4_decim_r  <= s3_decim_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_index_r <= '0;
      s2_valid_r <= 1'b0;
      s2_index_r <= '0;
      s3_valid_r <= 1'b0;
      s3_index_r <= '0;
      s4_valid_r <= 1'b0;
      s4_index_r <= '0;
    end else begin
      s1_valid_r <= (grant != '0) && !kill;
      s1_index_r <= grant_index;
      s2_valid_r <= s1_valid_r && !kill;
      s2_index_r <= s1_index_r;
      s3_valid_r <= s2_valid_r && !kill;
      s3_index_r <= s2_index_r;
      s4_valid_r <= commit;
      s4_index_r <= s3_index_r;
    end
  end

  // ===========================================================================
  // Tick slot write
  // ===========================================================================
  tick_slot_t derived;
  logic       advance;
  sidx_t      step;

  assign advance = s4_behind_r || (i_next_tick_num != s4_num_r);
  assign step    = advance ? sidx_t'(s4_period_r) : '0;

  always_comb begin
    derived.sidx = '1;
    derived.num  = '0;
    if (s4_on_r) begin
      derived.sidx = (s4_tick_r + step - s4_n0_r) >> s4_decim_r;
      derived.num  = s4_num_r + 16'(advance);
    end
  end

  assign o_write       = s4_valid_r;
  assign o_write_index = s4_index_r;
  assign o_write_tick  = derived;

  // ===========================================================================
  // Channel flags
  // ===========================================================================
  // Every skip names the time base's next tick at its commit. A skip stops
  // counting as soon as that tick has arrived, because the ticks of a
  // sequence that started behind the index arrive at consecutive instants.
  logic [        15:0] skip_num_r;
  logic                skip_live;
  logic [CHANNELS-1:0] joined_nxt;
  logic [CHANNELS-1:0] skip_nxt;
  logic [CHANNELS-1:0] fresh_nxt;

  always_comb begin
    joined_nxt = joined_r;
    skip_nxt   = skip_r;
    fresh_nxt  = fresh_r;

    if (!skip_live) begin
      skip_nxt = '0;
    end
    if (commit) begin
      joined_nxt[s3_index_r] = 1'b1;
      skip_nxt[s3_index_r]   = tick_on && behind;
    end
    if (s4_valid_r) begin
      fresh_nxt[s4_index_r] = 1'b1;
    end
    if (i_take) begin
      fresh_nxt[i_take_index] = 1'b0;
    end

    if (enable_rise) begin
      joined_nxt = '0;
      skip_nxt   = '0;
    end
    joined_nxt = joined_nxt & ~restarted;
    skip_nxt   = skip_nxt & ~restarted;
    if (i_start) begin
      joined_nxt[i_start_index] = 1'b0;
      skip_nxt[i_start_index]   = 1'b0;
      fresh_nxt[i_start_index]  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      joined_r   <= '0;
      skip_r     <= '0;
      fresh_r    <= '0;
      skip_num_r <= '0;
    end else begin
      joined_r <= joined_nxt;
      skip_r   <= skip_nxt;
      fresh_r  <= fresh_nxt;
      if (commit) begin
        skip_num_r <= i_next_tick_num;
      end
    end
  end

  assign skip_live = (i_next_tick_num == skip_num_r);

  logic [CHANNELS-1:0] writing;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      writing[c] = s4_valid_r && (32'(s4_index_r) == c);
    end
  end

  assign o_derived = joined_r & ~writing;
  assign o_fresh   = fresh_r;
  assign o_member  = i_active & joined_r & ~(skip_live ? skip_r : '0) & ~restarted;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_member_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_member & ~i_active) == '0)
  else $error("dgn_sched_tick: an inactive channel is in the tick set");

  a_fresh_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fresh_r & i_in_flight) == '0)
  else $error("dgn_sched_tick: a derived tick waits for a channel in flight");

  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> !i_in_flight[s3_index_r] && !joined_r[s3_index_r])
  else $error("dgn_sched_tick: derivation for a channel in flight or already derived");

  a_write_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write && !enable_rise && !restarted[o_write_index] |-> joined_r[o_write_index])
  else $error("dgn_sched_tick: tick slot written for a channel not derived");

  a_take_derived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> joined_r[i_take_index] && !writing[i_take_index])
  else $error("dgn_sched_tick: dispatch of a channel before its tick slot is written");

  a_stages_distinct_12 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s2_valid_r |-> s1_index_r != s2_index_r)
  else $error("dgn_sched_tick: one channel twice in the derivation pipe");

  a_stages_distinct_13 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s3_valid_r |-> s1_index_r != s3_index_r)
  else $error("dgn_sched_tick: one channel twice in the derivation pipe");

  a_stages_distinct_23 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s3_valid_r |-> s2_index_r != s3_index_r)
  else $error("dgn_sched_tick: one channel twice in the derivation pipe");

  a_derived_after_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write && s4_on_r |-> s4_tick_r + step >= s4_n0_r)
  else $error("dgn_sched_tick: next tick derived before the stream start");
`endif

endmodule
