// =============================================================================
// dgn_lock_ind.sv : lock indicators, C/N0 window and loss of lock
// =============================================================================

module dgn_lock_ind
  import dgn_pkg::*;
  import dgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input step_e         i_step,
    // Only the indicator fields of the state and settings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_channel_t i_state,
    input lock_cfg_t     i_cfg,
    input event_t        i_ev,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      o_one,
    output logic                      o_sign,
    output logic          [SEC_W-1:0] o_closing,
    output logic                      o_cn0_go,
    output logic                      o_cn0_done,
    output logic                      o_lol,
    output lock_channel_t             o_state
);

  localparam logic [LOG_W:0] PLI_UNITY_LOG = (LOG_W + 1)'(14 * 65536);

  // ---------------------------------------------------------------------------
  // Channel fields in hand
  // ---------------------------------------------------------------------------
  lock_channel_t                st_r;

  // ---------------------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------------------
  logic                         one_r;
  logic                         sign_r;
  logic          [   SEC_W-1:0] closing_r;
  logic                         cn0_go_r;
  logic                         lol_r;
  logic signed   [SCALED_W-1:0] scaled_i_r;
  logic signed   [SCALED_W-1:0] scaled_q_r;
  logic signed   [        31:0] ii_r;
  logic signed   [        31:0] qq_r;
  logic signed   [        31:0] dot_a_r;
  logic signed   [        31:0] dot_b_r;
  logic signed   [        31:0] cross_a_r;
  logic signed   [        31:0] cross_b_r;
  logic signed   [        31:0] nbd_r;
  logic          [ POWER_W-1:0] nbp_r;
  logic signed   [        32:0] dot_r;
  logic signed   [        32:0] cross_r;
  logic signed   [        32:0] diff_d_r;
  logic signed   [        32:0] diff_p_r;
  logic          [        31:0] abs_dot_r;
  logic          [        31:0] abs_cross_r;
  logic          [        31:0] part_high_r;
  logic          [        31:0] part_mid_r;
  logic          [        31:0] part_low_r;
  logic                         freq_good_r;
  logic          [        63:0] power_sq_r;
  logic          [        31:0] thr_low_r;
  logic          [        31:0] thr_high_r;
  logic          [   LOG_W-1:0] log_fd_r;
  logic          [   LOG_W-1:0] log_fp_r;
  logic signed   [     LOG_W:0] log_diff_r;

  // ---------------------------------------------------------------------------
  // C/N0 engine
  // ---------------------------------------------------------------------------
  logic                         cn0_done;
  logic          [        15:0] cn0_value;

  dgn_lock_cn0 u_cn0 (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_step == S_PLI2 && cn0_go_r),
      .i_s2            (st_r.s2),
      .i_s4            (st_r.s4),
      .i_avg           (i_cfg.cn0_avg),
      .i_periods       (st_r.win_periods),
      .i_code_period_db(i_cfg.code_period_db),
      .o_done          (cn0_done),
      .o_cn0           (cn0_value)
  );

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  logic        [  SEC_W-1:0] last_index;
  logic signed [  POWER_W:0] fd_next;
  logic signed [  POWER_W:0] fp_next;
  logic        [       38:0] cross_scaled;
  logic signed [       47:0] fd_scaled;
  logic signed [       47:0] thr_product;
  logic                      above;
  logic        [        3:0] pll_count_next;
  logic        [        3:0] fll_count_next;
  logic        [  LOW_W-1:0] pli_high_next;
  logic        [  LOW_W-1:0] pli_low_next;
  logic        [  LOW_W-1:0] freq_low_next;
  logic                      pll_lock_next;
  logic                      armed_next;
  logic        [  WIN_W-1:0] window_size;
  logic                      restart_window;
  logic        [       15:0] pli_mag;
  logic        [       47:0] pli_exp;
  logic        [POWER_W-1:0] fd_magnitude;

  assign last_index = SEC_W'(i_cfg.sec_len - 1'b1);

  assign fd_next = st_r.have_prev ? $signed(
      {st_r.fd[POWER_W-1], st_r.fd}
  ) + (diff_d_r >>> i_cfg.pli_filter) : $signed(
      {nbd_r[31], nbd_r}
  );
  assign fp_next = st_r.have_prev ? $signed(
      {1'b0, st_r.fp}
  ) + (diff_p_r >>> i_cfg.pli_filter) : $signed(
      {1'b0, nbp_r}
  );

  assign cross_scaled = 39'(abs_cross_r) << i_cfg.fll_shift;
  assign fd_scaled = 48'(st_r.fd) <<< 14;
  assign thr_product = $signed({thr_high_r, 16'd0}) + $signed({16'd0, thr_low_r});
  assign above = fd_scaled > thr_product;

  assign pll_count_next = count_step(st_r.pll_count, above, i_cfg.lock_count);
  assign fll_count_next = count_step(st_r.fll_count, freq_good_r, i_cfg.lock_count);
  assign pli_high_next = run_step(st_r.pli_high, !above);
  assign pli_low_next = run_step(st_r.pli_low, above);
  assign freq_low_next = st_r.have_prev ? run_step(st_r.freq_low, freq_good_r) : st_r.freq_low;
  assign pll_lock_next  = (pll_count_next == i_cfg.lock_count) ? 1'b1 :
                          (pll_count_next == '0) ? 1'b0 : st_r.pll_lock;
  assign armed_next = st_r.armed || (pli_high_next >= i_cfg.lol_count);

  assign window_size = WIN_W'(1) << i_cfg.cn0_avg;
  assign restart_window = (st_r.win_count == '0) || (st_r.win_periods != i_ev.periods);

  assign pli_exp = exp2_fix(LOG_W'(log_diff_r));
  assign pli_mag = (pli_exp > 48'd16384) ? 16'd16384 : pli_exp[15:0];

  assign fd_magnitude = st_r.fd[POWER_W-1] ? POWER_W'(-st_r.fd) : POWER_W'(st_r.fd);

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  // request flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cn0_go_r    <= 1'b0;
      lol_r       <= 1'b0;
      one_r       <= 1'b0;
      sign_r      <= 1'b0;
      freq_good_r <= 1'b0;
    end else begin
      case (i_step)
        S_READ: begin
          cn0_go_r <= 1'b0;
          lol_r    <= 1'b0;
        end

        S_SCALE: begin
          sign_r <= i_ev.sums[TAP_P].i[31];
          one_r  <= (i_ev.periods == INTEG_W'(1));
        end

        S_FILT2: begin
          freq_good_r <= cross_scaled < 39'(abs_dot_r);
        end

        S_THR1: begin
          cn0_go_r <= restart_window ? (window_size == WIN_W'(1)) :
              (st_r.win_count + 1'b1 == window_size);
        end

        S_THR2: begin
          lol_r <= armed_next && (i_cfg.lol_count != '0) &&
              (pli_low_next >= i_cfg.lol_count || freq_low_next >= i_cfg.lol_count);
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (i_step)
      S_READ: begin
        st_r <= i_state;
      end

      // scaled prompt and closing index
      S_SCALE: begin
        scaled_i_r <= scale_prompt(i_ev.sums[TAP_P].i, i_cfg.prompt_shift);
        scaled_q_r <= scale_prompt(i_ev.sums[TAP_P].q, i_cfg.prompt_shift);
        closing_r  <= (i_ev.sec_idx[0] == '0) ? last_index : i_ev.sec_idx[0] - 1'b1;
      end

      S_MULT: begin
        ii_r      <= scaled_i_r * scaled_i_r;
        qq_r      <= scaled_q_r * scaled_q_r;
        dot_a_r   <= st_r.prev_i * scaled_i_r;
        dot_b_r   <= st_r.prev_q * scaled_q_r;
        cross_a_r <= st_r.prev_i * scaled_q_r;
        cross_b_r <= st_r.prev_q * scaled_i_r;
      end

      // powers
      S_ADD: begin
        nbd_r   <= ii_r - qq_r;
        nbp_r   <= POWER_W'(ii_r) + POWER_W'(qq_r);
        dot_r   <= 33'(dot_a_r) + 33'(dot_b_r);
        cross_r <= 33'(cross_a_r) - 33'(cross_b_r);
      end

      // filter differences, rotation magnitudes, power square
      S_FILT1: begin
        diff_d_r    <= 33'(nbd_r) - 33'(st_r.fd);
        diff_p_r    <= $signed({1'b0, nbp_r}) - $signed({1'b0, st_r.fp});
        abs_dot_r   <= dot_r[32] ? 32'(-dot_r) : 32'(dot_r);
        abs_cross_r <= cross_r[32] ? 32'(-cross_r) : 32'(cross_r);
        part_high_r <= nbp_r[31:16] * nbp_r[31:16];
        part_mid_r  <= nbp_r[31:16] * nbp_r[15:0];
        part_low_r  <= nbp_r[15:0] * nbp_r[15:0];
      end

      // filters, frequency test, cycle slip
      S_FILT2: begin
        st_r.fd    <= POWER_W'(fd_next);
        st_r.fp    <= POWER_W'(fp_next);
        power_sq_r <= {part_high_r, 32'd0} + {15'd0, part_mid_r, 17'd0} + {32'd0, part_low_r};
        if (st_r.have_prev && st_r.pll_lock && abs_cross_r > abs_dot_r) begin
          st_r.cycle_slip <= 1'b1;
        end
      end

      // threshold product, C/N0 window
      S_THR1: begin
        thr_low_r  <= 32'(i_cfg.pli_threshold) * 32'(st_r.fp[15:0]);
        thr_high_r <= 32'(i_cfg.pli_threshold) * 32'(st_r.fp[31:16]);
        if (restart_window) begin
          st_r.s2          <= S2_W'(nbp_r);
          st_r.s4          <= S4_W'(power_sq_r);
          st_r.win_count   <= WIN_W'(1);
          st_r.win_periods <= i_ev.periods;
        end else begin
          st_r.s2        <= st_r.s2 + S2_W'(nbp_r);
          st_r.s4        <= st_r.s4 + S4_W'(power_sq_r);
          st_r.win_count <= st_r.win_count + 1'b1;
        end
      end

      // lock counters, loss-of-lock runs, previous prompt
      S_THR2: begin
        st_r.pll_count <= pll_count_next;
        st_r.pll_lock  <= pll_lock_next;
        if (st_r.have_prev) begin
          st_r.fll_count <= fll_count_next;
          if (fll_count_next == i_cfg.lock_count) begin
            st_r.fll_lock <= 1'b1;
          end else if (fll_count_next == '0) begin
            st_r.fll_lock <= 1'b0;
          end
        end
        st_r.pli_high <= pli_high_next;
        st_r.pli_low <= pli_low_next;
        st_r.freq_low <= freq_low_next;
        st_r.armed <= armed_next;
        st_r.have_prev <= 1'b1;
        st_r.prev_one <= one_r;
        st_r.prev_i <= scaled_i_r;
        st_r.prev_q <= scaled_q_r;
      end

      S_LOG: begin
        log_fd_r <= log2_fix(64'(fd_magnitude));
        log_fp_r <= log2_fix(64'(st_r.fp));
      end

      S_PLI1: begin
        log_diff_r <= $signed(PLI_UNITY_LOG) - $signed({1'b0, log_fp_r}) +
            $signed({1'b0, log_fd_r});
      end

      S_PLI2: begin
        if (st_r.fd == '0 || st_r.fp == '0) begin
          st_r.pli <= '0;
        end else if (log_fp_r < log_fd_r) begin
          st_r.pli <= st_r.fd[31] ? -16'sd16384 : 16'sd16384;
        end else if (log_diff_r < 0) begin
          st_r.pli <= '0;
        end else begin
          st_r.pli <= st_r.fd[31] ? -pli_mag : pli_mag;
        end
      end

      S_CN0: begin
        if (cn0_done) begin
          st_r.cn0       <= cn0_value;
          st_r.win_count <= '0;
          st_r.s2        <= '0;
          st_r.s4        <= '0;
        end
      end

      // loss of lock: the lock indicators start again from nothing
      S_LOL: begin
        if (lol_r) begin
          st_r.lol       <= 1'b1;
          st_r.pll_count <= '0;
          st_r.pll_lock  <= 1'b0;
          st_r.fll_count <= '0;
          st_r.fll_lock  <= 1'b0;
          st_r.pli_high  <= '0;
          st_r.pli_low   <= '0;
          st_r.freq_low  <= '0;
          st_r.armed     <= 1'b0;
        end
      end

      default: ;
    endcase
  end

  assign o_one      = one_r;
  assign o_sign     = sign_r;
  assign o_closing  = closing_r;
  assign o_cn0_go   = cn0_go_r;
  assign o_cn0_done = cn0_done;
  assign o_lol      = lol_r;
  assign o_state    = st_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_cn0_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cn0_done |-> i_step == S_CN0);

  a_filter_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_step == S_FILT2 |->
                   (fd_next[POWER_W] == fd_next[POWER_W-1]) && !fp_next[POWER_W]);

  a_lol_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step == S_LOL && lol_r |-> st_r.armed);

  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_step == S_THR2 |->
                   (!above || pll_count_next <= i_cfg.lock_count) &&
                   (!freq_good_r || fll_count_next <= i_cfg.lock_count));

  a_flags_reset :
  assert property (@(posedge i_clk)
                   !i_rst_n |=> !cn0_go_r && !lol_r && !one_r && !sign_r && !freq_good_r);
`endif

endmodule
