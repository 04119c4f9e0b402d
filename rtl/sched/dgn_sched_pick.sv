// =============================================================================
// dgn_sched_pick.sv : oldest-block channel selection tree
// =============================================================================

module dgn_sched_pick
  import dgn_pkg::*;
  import dgn_sched_pkg::*;
#(
    parameter int CHANNELS = 64
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [CHANNELS-1:0]            i_eligible,
    input  logic [CHANNELS-1:0][LAG_W-1:0] i_lag,
    input  ch_t                            i_last,
    output logic                           o_valid,
    output ch_t                            o_channel
);

  // ---------------------------------------------------------------------------
  // Tree geometry
  // ---------------------------------------------------------------------------
  // Level 0 holds the registered leaf keys and level LEVELS the root. The
  // level MID_LEVEL is registered as well, so no stage has more than four
  // comparators in series.
  localparam int LEVELS = $clog2(CHANNELS);
  localparam int LEAVES = 1 << LEVELS;
  localparam int MID_LEVEL = (LEVELS + 1) / 2;
  localparam int KEY_W = 1 + LAG_W + 1;
  localparam int NODE_W = KEY_W + CH_W;

  // Key: eligible, lag, after the last channel served. The larger key wins
  // and a tie goes to the lower channel, which makes equal lags round robin.
  function automatic logic [NODE_W-1:0] best(input logic [NODE_W-1:0] left,
                                             input logic [NODE_W-1:0] right);
    return (right[NODE_W-1:CH_W] > left[NODE_W-1:CH_W]) ? right : left;
  endfunction

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;

    logic [NODES-1:0][NODE_W-1:0] node;

    if (level == 0) begin : g_leaves
      logic [NODES-1:0][NODE_W-1:0] leaf_nxt;

      always_comb begin
        for (int i = 0; i < NODES; i++) begin
          if (i < CHANNELS) begin
            leaf_nxt[i] = {i_eligible[i], i_lag[i], (CH_W'(i) > i_last), CH_W'(i)};
          end else begin
            leaf_nxt[i] = {1'b0, LAG_W'(0), 1'b0, CH_W'(i)};
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          node <= '0;
        end else begin
          node <= leaf_nxt;
        end
      end
    end else begin : g_inner
      logic [NODES-1:0][NODE_W-1:0] node_nxt;

      always_comb begin
        for (int i = 0; i < NODES; i++) begin
          node_nxt[i] = best(g_level[level-1].node[2*i], g_level[level-1].node[2*i+1]);
        end
      end

      if (level == MID_LEVEL || level == LEVELS) begin : g_reg
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            node <= '0;
          end else begin
            node <= node_nxt;
          end
        end
      end else begin : g_comb
        assign node = node_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Winner
  // ---------------------------------------------------------------------------
  assign o_valid   = g_level[LEVELS].node[0][NODE_W-1];
  assign o_channel = g_level[LEVELS].node[0][CH_W-1:0];

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_winner_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> 32'(o_channel) < CHANNELS)
  else $error("dgn_sched_pick: winner beyond CHANNELS");
`endif

endmodule
