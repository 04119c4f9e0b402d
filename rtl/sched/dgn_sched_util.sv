// =============================================================================
// dgn_sched_util.sv : lane utilization counters
// =============================================================================

module dgn_sched_util
  import dgn_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [LANES-1:0] i_lane_busy,
    input  logic             i_clear,
    output logic [     47:0] o_busy,
    output logic [     47:0] o_elapsed
);

  logic [LANES-1:0] lane_busy_r;
  logic [     47:0] busy_r;
  logic [     47:0] elapsed_r;
  logic [      2:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int l = 0; l < LANES; l++) begin
      busy_count = busy_count + 3'(lane_busy_r[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_busy_r <= '0;
      busy_r      <= '0;
      elapsed_r   <= '0;
    end else begin
      lane_busy_r <= i_lane_busy;
      if (i_clear) begin
        busy_r    <= '0;
        elapsed_r <= '0;
      end else begin
        busy_r    <= busy_r + 48'(busy_count);
        elapsed_r <= elapsed_r + 48'd1;
      end
    end
  end

  assign o_busy    = busy_r;
  assign o_elapsed = elapsed_r;

endmodule
