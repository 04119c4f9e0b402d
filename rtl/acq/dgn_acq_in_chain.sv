// =============================================================================
// dgn_acq_in_chain.sv : acquisition mixer, resampler and requantizer
// =============================================================================

module dgn_acq_in_chain
  import dgn_pkg::*;
  import dgn_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Restart at s0, settings stable until the next restart
    input logic        i_restart,
    input logic [ 1:0] i_s0_lane,
    input logic [31:0] i_center,
    input logic [31:0] i_ratio,
    input logic [ 3:0] i_shift,

    // Sample beats
    input logic                     i_beat_valid,
    input beat_t                    i_beat,
    input logic  [BEAT_SAMPLES-1:0] i_beat_mask,
    input sidx_t                    i_beat_sidx,

    // Points, at most one per lane
    output logic   [BEAT_SAMPLES-1:0] o_point_valid,
    output point_t [BEAT_SAMPLES-1:0] o_point,
    output sidx_t                     o_point_sidx,
    output logic                      o_busy
);

  localparam int LANES_N = BEAT_SAMPLES;
  localparam int LEVEL_W = RF_BITS + 1;  // 2y + 1 of a stream sample
  localparam int LEVEL_MAX = (1 << RF_BITS) - 1;
  localparam int MIX_W = 7;  // mixed level, up to 3 x 15 in half LSBs
  localparam int MIX_MAX = 3 * LEVEL_MAX;
  localparam int SHIFT_W = 5;  // SHIFT + 1, 1 to 16
  localparam int PREFIX_W = MIX_W + 2;
  localparam int POINT_SUM_W = 32;
  localparam int RHO_W = 32;
  localparam int RHO_ACC_W = RHO_W + 3;
  localparam int CLAMP = 127;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [PREFIX_W-1:0] prefix_t;
  typedef logic signed [POINT_SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Multiples of the center frequency and ratio for the lanes of a beat
  logic [  LANES_N:0][         31:0] center_mul_r;
  logic [  LANES_N:0][RHO_ACC_W-1:0] ratio_mul_r;
  logic [SHIFT_W-1:0]                shift_r;
  logic [       31:0]                round_r;

  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      for (int m = 0; m <= LANES_N; m++) begin
        center_mul_r[m] <= i_center * 32'(m);
        ratio_mul_r[m]  <= RHO_ACC_W'(i_ratio) * RHO_ACC_W'(m);
      end
      shift_r <= SHIFT_W'(i_shift) + 1'b1;
      round_r <= 32'(1) << i_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Mixer
  // ---------------------------------------------------------------------------
  // Lane l of the first beat is sample l - s0_lane, so the phase starts at
  // -s0_lane * center and every lane adds its own multiple. Stream sample y
  // enters as its level 2y + 1 in half LSBs.
  logic [       31:0]       theta_r;
  logic [LANES_N-1:0][31:0] theta;
  mix_t [LANES_N-1:0]       mix_i;
  mix_t [LANES_N-1:0]       mix_q;

  always_comb begin
    for (int l = 0; l < LANES_N; l++) begin
      logic [2:0] k;
      logic signed [2:0] c;
      logic signed [2:0] s;
      level_t level_i;
      level_t level_q;
      theta[l] = theta_r + center_mul_r[l];
      k        = theta[l][31:29];
      c        = phase_cos(k);
      s        = phase_sin(k);
      level_i  = {i_beat[l].i, 1'b1};
      level_q  = {i_beat[l].q, 1'b1};
      mix_i[l] = mix_t'(level_i) * mix_t'(c) + mix_t'(level_q) * mix_t'(s);
      mix_q[l] = mix_t'(level_q) * mix_t'(c) - mix_t'(level_i) * mix_t'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      theta_r <= -(i_center * 32'(i_s0_lane));
    end else if (i_beat_valid) begin
      theta_r <= theta_r + center_mul_r[LANES_N];
    end
  end

  logic                s1_valid_r;
  logic  [LANES_N-1:0] s1_mask_r;
  mix_t  [LANES_N-1:0] s1_i_r;
  mix_t  [LANES_N-1:0] s1_q_r;
  sidx_t               s1_sidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_beat_valid && !i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      s1_mask_r <= i_beat_mask;
      s1_i_r    <= mix_i;
      s1_q_r    <= mix_q;
      s1_sidx_r <= i_beat_sidx;
    end
  end

  // ---------------------------------------------------------------------------
  // Resampler phase
  // ---------------------------------------------------------------------------
  // Valid lanes are a suffix of the beat, so lane l has taken count[l]
  // steps of the ratio, and a point ends at every lane where the integer
  // part of rho + count * ratio moves on.
  logic    [  RHO_W-1:0]                rho_r;
  logic    [LANES_N-1:0][          2:0] step_count;
  logic    [LANES_N-1:0][RHO_ACC_W-1:0] rho_acc;
  logic    [LANES_N-1:0]                ends;
  prefix_t [LANES_N-1:0]                prefix_i;
  prefix_t [LANES_N-1:0]                prefix_q;

  always_comb begin
    logic [2:0] count;
    logic [2:0] whole_prev;
    prefix_t run_i;
    prefix_t run_q;
    count      = '0;
    whole_prev = '0;
    run_i      = '0;
    run_q      = '0;
    for (int l = 0; l < LANES_N; l++) begin
      count = count + 3'(s1_mask_r[l]);
      step_count[l] = count;
      rho_acc[l] = RHO_ACC_W'(rho_r) + ratio_mul_r[count];
      ends[l] = s1_mask_r[l] && (rho_acc[l][RHO_ACC_W-1:RHO_W] != whole_prev);
      whole_prev = rho_acc[l][RHO_ACC_W-1:RHO_W];
      if (s1_mask_r[l]) begin
        run_i = run_i + PREFIX_W'(s1_i_r[l]);
        run_q = run_q + PREFIX_W'(s1_q_r[l]);
      end
      prefix_i[l] = run_i;
      prefix_q[l] = run_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      rho_r <= '0;
    end else if (s1_valid_r) begin
      rho_r <= rho_acc[LANES_N-1][RHO_W-1:0];
    end
  end

  logic                  s2_valid_r;
  logic    [LANES_N-1:0] s2_ends_r;
  prefix_t [LANES_N-1:0] s2_pi_r;
  prefix_t [LANES_N-1:0] s2_pq_r;
  sidx_t                 s2_sidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && !i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_ends_r <= ends;
      s2_pi_r   <= prefix_i;
      s2_pq_r   <= prefix_q;
      s2_sidx_r <= s1_sidx_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Point sums
  // ---------------------------------------------------------------------------
  // A point is the running sum plus the lanes up to its end, or only the
  // lanes since the previous end in the same beat.
  sum_t               run_i_r;
  sum_t               run_q_r;
  sum_t [LANES_N-1:0] point_i;
  sum_t [LANES_N-1:0] point_q;
  sum_t               run_i_nxt;
  sum_t               run_q_nxt;

  always_comb begin
    logic    seen;
    prefix_t base_i;
    prefix_t base_q;
    seen   = 1'b0;
    base_i = '0;
    base_q = '0;
    for (int l = 0; l < LANES_N; l++) begin
      if (seen) begin
        point_i[l] = POINT_SUM_W'(s2_pi_r[l] - base_i);
        point_q[l] = POINT_SUM_W'(s2_pq_r[l] - base_q);
      end else begin
        point_i[l] = run_i_r + POINT_SUM_W'(s2_pi_r[l]);
        point_q[l] = run_q_r + POINT_SUM_W'(s2_pq_r[l]);
      end
      if (s2_ends_r[l]) begin
        seen   = 1'b1;
        base_i = s2_pi_r[l];
        base_q = s2_pq_r[l];
      end
    end
    if (seen) begin
      run_i_nxt = POINT_SUM_W'(s2_pi_r[LANES_N-1] - base_i);
      run_q_nxt = POINT_SUM_W'(s2_pq_r[LANES_N-1] - base_q);
    end else begin
      run_i_nxt = point_i[LANES_N-1];
      run_q_nxt = point_q[LANES_N-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      run_i_r <= '0;
      run_q_r <= '0;
    end else if (s2_valid_r) begin
      run_i_r <= run_i_nxt;
      run_q_r <= run_q_nxt;
    end
  end

  logic                s3_valid_r;
  logic  [LANES_N-1:0] s3_ends_r;
  sum_t  [LANES_N-1:0] s3_i_r;
  sum_t  [LANES_N-1:0] s3_q_r;
  sidx_t               s3_sidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && !i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_ends_r <= s2_ends_r;
      s3_i_r    <= point_i;
      s3_q_r    <= point_q;
      s3_sidx_r <= s2_sidx_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Requantizer
  // ---------------------------------------------------------------------------
  // Point sums are in half LSBs, so the shift is SHIFT + 1 and the rounding
  // term 2^SHIFT, which leaves points in LSBs.
  sum_t [LANES_N-1:0] shifted_i;
  sum_t [LANES_N-1:0] shifted_q;

  always_comb begin
    for (int l = 0; l < LANES_N; l++) begin
      shifted_i[l] = (s3_i_r[l] + sum_t'(round_r)) >>> shift_r;
      shifted_q[l] = (s3_q_r[l] + sum_t'(round_r)) >>> shift_r;
    end
  end

  logic                s4_valid_r;
  logic  [LANES_N-1:0] s4_ends_r;
  sum_t  [LANES_N-1:0] s4_i_r;
  sum_t  [LANES_N-1:0] s4_q_r;
  sidx_t               s4_sidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r && !i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_ends_r <= s3_ends_r;
      s4_i_r    <= shifted_i;
      s4_q_r    <= shifted_q;
      s4_sidx_r <= s3_sidx_r;
    end
  end

  function automatic logic signed [POINT_W-1:0] clamp_point(input sum_t value);
    if (value > sum_t'(CLAMP)) begin
      return POINT_W'(CLAMP);
    end else if (value < -sum_t'(CLAMP)) begin
      return -POINT_W'(CLAMP);
    end
    return POINT_W'(value);
  endfunction

  logic   [LANES_N-1:0] s5_valid_r;
  point_t [LANES_N-1:0] s5_point_r;
  sidx_t                s5_sidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= '0;
    end else begin
      s5_valid_r <= (s4_valid_r && !i_restart) ? s4_ends_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      for (int l = 0; l < LANES_N; l++) begin
        s5_point_r[l].i <= clamp_point(s4_i_r[l]);
        s5_point_r[l].q <= clamp_point(s4_q_r[l]);
      end
      s5_sidx_r <= s4_sidx_r;
    end
  end

  assign o_point_valid = s5_valid_r;
  assign o_point = s5_point_r;
  assign o_point_sidx = s5_sidx_r;
  assign o_busy        = i_beat_valid || s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r
                         || s5_valid_r != '0;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (MIX_MAX < (1 << (MIX_W - 1)) && LANES_N * MIX_MAX < (1 << (PREFIX_W - 1)))
    else $fatal(1, "dgn_acq_in_chain: mixer or prefix width too small");
  end

  a_mask_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> i_beat_mask[LANES_N-1] && (i_beat_mask & (i_beat_mask - 1'b1)) ==
        ((i_beat_mask << 1) & i_beat_mask))
  else $error("dgn_acq_in_chain: beat lanes are not a suffix");

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> rho_acc[LANES_N-1][RHO_ACC_W-1:RHO_W] <= 3'(step_count[LANES_N-1]))
  else $error("dgn_acq_in_chain: more than one point per sample");

  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> !o_busy)
  else $error("dgn_acq_in_chain: restart with beats in flight");
`endif

endmodule
