// =============================================================================
// dgn_sched_release.sv : per-stream ring release point
// =============================================================================

module dgn_sched_release
  import dgn_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int STREAMS  = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic    [CHANNELS-1:0] i_active,
    input  stream_t [CHANNELS-1:0] i_stream,
    input  blk_t    [CHANNELS-1:0] i_next_block,
    input  blk_t    [ STREAMS-1:0] i_wblock,
    input  logic                   i_start_valid,
    input  stream_t                i_start_stream,
    input  blk_t                   i_start_block,
    output blk_t    [ STREAMS-1:0] o_release,
    output logic    [ STREAMS-1:0] o_release_valid
);

  // The sweep visits one channel per clock and publishes the per-stream
  // minimum after the last channel. A channel's next block only grows between
  // STARTs, so a published value never exceeds the true one. A START can move
  // a block backwards, so its block is held as an override until two further
  // sweeps have seen the channel.
  localparam int INDEX_W = $clog2(CHANNELS);
  localparam int LAST = CHANNELS - 1;

  // ---------------------------------------------------------------------------
  // Sweep read
  // ---------------------------------------------------------------------------
  logic    [INDEX_W-1:0] index_r;
  logic                  seen_active_r;
  stream_t               seen_stream_r;
  blk_t                  seen_block_r;
  logic                  seen_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r       <= '0;
      seen_active_r <= 1'b0;
      seen_stream_r <= '0;
      seen_block_r  <= '0;
      seen_last_r   <= 1'b0;
    end else begin
      index_r       <= (32'(index_r) == LAST) ? '0 : index_r + 1'b1;
      seen_active_r <= i_active[index_r];
      seen_stream_r <= i_stream[index_r];
      seen_block_r  <= i_next_block[index_r];
      seen_last_r   <= (32'(index_r) == LAST);
    end
  end

  // ---------------------------------------------------------------------------
  // Running minimum and publication
  // ---------------------------------------------------------------------------
  blk_t [STREAMS-1:0] run_min_r;
  logic [STREAMS-1:0] run_valid_r;
  blk_t [STREAMS-1:0] pub_min_r;
  logic [STREAMS-1:0] pub_valid_r;
  blk_t [STREAMS-1:0] run_min_nxt;
  logic [STREAMS-1:0] run_valid_nxt;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      run_min_nxt[s]   = run_min_r[s];
      run_valid_nxt[s] = run_valid_r[s];
      if (seen_active_r && 32'(seen_stream_r) == s) begin
        if (!run_valid_r[s] || seen_block_r < run_min_r[s]) begin
          run_min_nxt[s] = seen_block_r;
        end
        run_valid_nxt[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_min_r   <= '0;
      run_valid_r <= '0;
      pub_min_r   <= '0;
      pub_valid_r <= '0;
    end else if (seen_last_r) begin
      run_min_r   <= '0;
      run_valid_r <= '0;
      pub_min_r   <= run_min_nxt;
      pub_valid_r <= run_valid_nxt;
    end else begin
      run_min_r   <= run_min_nxt;
      run_valid_r <= run_valid_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // START override
  // ---------------------------------------------------------------------------
  blk_t [STREAMS-1:0]      hold_block_r;
  logic [STREAMS-1:0]      hold_valid_r;
  logic [STREAMS-1:0][1:0] hold_sweeps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_block_r  <= '0;
      hold_valid_r  <= '0;
      hold_sweeps_r <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (i_start_valid && 32'(i_start_stream) == s) begin
          hold_valid_r[s]  <= 1'b1;
          hold_sweeps_r[s] <= 2'd2;
          if (!hold_valid_r[s] || i_start_block < hold_block_r[s]) begin
            hold_block_r[s] <= i_start_block;
          end
        end else if (seen_last_r && hold_valid_r[s]) begin
          hold_sweeps_r[s] <= hold_sweeps_r[s] - 2'd1;
          if (hold_sweeps_r[s] == 2'd1) begin
            hold_valid_r[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // A release point above W is clamped to W, which happens after a stream
  // restarts its block numbering under channels that are still active.
  blk_t [STREAMS-1:0] release_nxt;
  logic [STREAMS-1:0] release_valid_nxt;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      release_nxt[s] = pub_min_r[s];
      if (hold_valid_r[s] && (!pub_valid_r[s] || hold_block_r[s] < pub_min_r[s])) begin
        release_nxt[s] = hold_block_r[s];
      end
      if (release_nxt[s] > i_wblock[s]) begin
        release_nxt[s] = i_wblock[s];
      end
      release_valid_nxt[s] = pub_valid_r[s] || hold_valid_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release       <= '0;
      o_release_valid <= '0;
    end else begin
      o_release       <= release_nxt;
      o_release_valid <= release_valid_nxt;
    end
  end

endmodule
