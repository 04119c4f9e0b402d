// =============================================================================
// dgn_loop_disc.sv : tap grouping, normalization and discriminators
// =============================================================================

module dgn_loop_disc
  import dgn_pkg::*;
  import dgn_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input seq_e       i_seq,
    input logic [3:0] i_idx,
    input logic       i_start,
    input logic       i_mac_idle,

    // Only the fields of the discriminators are read
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_event_t       i_dump,
    input loop_cfg_t         i_cfg,
    input loop_state_t       i_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input stage_e            i_stage,
    input logic        [9:0] i_periods,
    input logic              i_stage_change,

    input mac_word_t [       12:0] i_mres,
    input logic                    i_div_start,
    input logic                    i_div_busy,
    input logic                    i_div_done,
    input logic      [   EC_W-1:0] i_div_q,
    input logic      [DIV_D_W-1:0] i_div_r,

    output logic                     o_update,
    output logic                     o_tracking,
    output logic                     o_group_done,
    output logic                     o_cord_idle,
    output logic                     o_jump,
    output logic                     o_jump_up,
    output logic signed [ ERR_W-1:0] o_ep,
    output logic signed [ ERR_W-1:0] o_ef,
    output logic signed [  EC_W-1:0] o_ec,
    output logic                     o_ref_valid,
    output logic signed [NORM_W-1:0] o_ref_i,
    output logic signed [NORM_W-1:0] o_ref_q,
    output logic                     o_wait_align,
    output logic        [       4:0] o_group,
    output tsums_t                   o_sums,
    output logic signed [  BJ_W-1:0] o_bj_cnt,
    output logic                     o_spow_valid,
    output logic        [SREF_W-1:0] o_spow_ref,
    output logic signed [SPOW_W-1:0] o_spow,
    output logic                     o_half_check,
    output logic                     o_half_skip,
    output logic                     o_half,
    output mac_req_t                 o_mac,
    output div_req_t                 o_div
);

  typedef logic signed [SPOW_W-1:0] spow_t;

  // ---------------------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------------------
  logic                      ref_valid_r;
  logic signed [ NORM_W-1:0] ref_i_r;
  logic signed [ NORM_W-1:0] ref_q_r;
  logic                      wait_align_r;
  logic        [        4:0] group_r;
  tsums_t                    sums_r;
  logic signed [   BJ_W-1:0] bj_cnt_r;
  logic                      spow_valid_r;
  logic        [ SREF_W-1:0] spow_ref_r;
  spow_t                     spow_r;
  logic                      half_check_r;
  logic                      half_skip_r;
  logic                      half_r;
  logic                      update_r;
  logic                      jump_r;
  logic                      jump_up_r;
  logic        [        2:0] cord_pend_r;
  tsums_t                    taps_r;
  logic        [        6:0] shift_r;
  logic        [ SREF_W-1:0] tap_shift_r;
  logic signed [ NORM_W-1:0] norm_r        [2*TAP_SUMS];
  logic signed [  ERR_W-1:0] ep_r;
  logic signed [  ERR_W-1:0] ef_r;
  logic signed [   EC_W-1:0] ec_r;
  logic        [  MAG_W-1:0] mag_r         [ CORD_TAPS];
  logic signed [MAC_R_W-1:0] cross_r;
  logic signed [MAC_R_W-1:0] dot_r;
  logic        [  POW_W-1:0] pow_e_r;
  logic        [  POW_W-1:0] pow_l_r;
  logic        [  POW_W-1:0] pow_p_r;
  logic        [  POW_W-1:0] pow_n_r;
  logic signed [    POW_W:0] dll_num_r;
  logic signed [    POW_W:0] power_r;
  spow_t                     spow_scaled_r;
  logic signed [   SPOW_W:0] spow_diff_r;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] abs64(input mac_word_t v);
    return (v < 0) ? 64'(-v) : 64'(v);
  endfunction

  function automatic logic [6:0] norm_shift(input logic [63:0] m);
    logic [6:0] len;
    len = bit_length(m);
    return (len > 7'(NORM_LIM)) ? len - 7'(NORM_LIM) : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Group decision
  // ---------------------------------------------------------------------------
  logic   tracking;
  logic   group_done;
  logic   pll_four;
  logic   fll_four;
  tsums_t dump_taps;
  tsums_t group_sum;

  assign tracking   = (i_stage == STAGE_AIDED) || (i_stage == STAGE_TRACK);
  assign group_done = (5'(group_r + 1'b1) >= i_cfg.track_acc);
  assign pll_four   = (i_cfg.pair | i_cfg.pilot) && tracking && !half_check_r;
  assign fll_four   = (i_cfg.pair | i_cfg.pilot) && tracking;

  always_comb begin
    for (int t = 0; t < TAP_SUMS; t++) begin
      dump_taps[2*t]   = TSUM_W'(i_dump.ev.sums[t].i);
      dump_taps[2*t+1] = TSUM_W'(i_dump.ev.sums[t].q);
      group_sum[2*t]   = sums_r[2*t] + dump_taps[2*t];
      group_sum[2*t+1] = sums_r[2*t+1] + dump_taps[2*t+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization scan
  // ---------------------------------------------------------------------------
  logic [63:0] tap_or;

  always_comb begin
    tap_or = '0;
    for (int k = 0; k < 2 * TAP_SUMS; k++) begin
      tap_or = tap_or | abs64(mac_word_t'(taps_r[k]));
    end
  end

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  logic                         cord_valid;
  logic signed [    NORM_W-1:0] cord_x;
  logic signed [    NORM_W-1:0] cord_y;
  logic                         cord_four;
  logic        [CORD_TAG_W-1:0] cord_tag;
  logic                         cord_out_valid;
  logic signed [     ERR_W-1:0] cord_angle;
  logic        [     MAG_W-1:0] cord_mag;
  logic        [CORD_TAG_W-1:0] cord_out_tag;

  // Issue order P, VE, VL
  function automatic int tap_of(input logic [1:0] k);
    case (k)
      2'd0:    return TAP_P;
      2'd1:    return TAP_VE;
      default: return TAP_VL;
    endcase
  endfunction

  always_comb begin
    cord_valid = 1'b0;
    cord_x     = '0;
    cord_y     = '0;
    cord_four  = 1'b0;
    cord_tag   = '0;
    if (i_seq == SQ_CORD_ISSUE && i_idx < 4'(CORD_TAPS)) begin
      cord_valid = 1'b1;
      cord_x     = norm_r[2*tap_of(i_idx[1:0])];
      cord_y     = norm_r[2*tap_of(i_idx[1:0])+1];
      cord_four  = (i_idx == '0) ? pll_four : 1'b0;
      cord_tag   = i_idx[2:0];
    end else if (i_seq == SQ_FLL_SHIFT) begin
      cord_valid = 1'b1;
      cord_x     = NORM_W'(dot_r >>> shift_r);
      cord_y     = NORM_W'(cross_r >>> shift_r);
      cord_four  = fll_four;
      cord_tag   = 3'd5;
    end
  end

  dgn_loop_cordic #(
      .TAG_W(CORD_TAG_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cord_valid),
      .i_x    (cord_x),
      .i_y    (cord_y),
      .i_four (cord_four),
      .i_tag  (cord_tag),
      .o_valid(cord_out_valid),
      .o_angle(cord_angle),
      .o_mag  (cord_mag),
      .o_tag  (cord_out_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cord_pend_r <= '0;
    end else begin
      cord_pend_r <= cord_pend_r + 3'(cord_valid) - 3'(cord_out_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Bump-jump decision
  // ---------------------------------------------------------------------------
  logic        [MAG_W-1:0] m_p;
  logic        [MAG_W-1:0] m_ve;
  logic        [MAG_W-1:0] m_vl;
  logic signed [ BJ_W-1:0] bj_next;
  logic                    bj_run;

  assign m_p    = mag_r[0];
  assign m_ve   = mag_r[1];
  assign m_vl   = mag_r[2];
  assign bj_run = i_cfg.bj_en && i_cfg.boc_en && tracking;

  always_comb begin
    if (m_ve > m_p && m_ve >= m_vl) begin
      bj_next = bj_cnt_r + 1'b1;
    end else if (m_vl > m_p) begin
      bj_next = bj_cnt_r - 1'b1;
    end else if (bj_cnt_r > 0) begin
      bj_next = bj_cnt_r - 1'b1;
    end else if (bj_cnt_r < 0) begin
      bj_next = bj_cnt_r + 1'b1;
    end else begin
      bj_next = bj_cnt_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Smoothed prompt power at the shift of this update
  // ---------------------------------------------------------------------------
  // A left shift that leaves the signed range saturates. The shift of the
  // previous writer is at most 19, so a shift of 62 or less covers every case.
  logic        [ 5:0] scale_up;
  logic        [ 5:0] scale_down;
  logic signed [63:0] spow_wide;
  logic signed [63:0] spow_back;
  spow_t              spow_up;
  spow_t              spow_down;
  spow_t              spow_scaled;
  localparam spow_t SPOW_LIM = spow_t'((64'sd1 <<< (SPOW_W - 1)) - 1);
  localparam logic [POW_W-1:0] POW_LIM = POW_W'(1) << (2 * NORM_LIM + 1);

  assign scale_up   = {spow_ref_r - tap_shift_r, 1'b0};
  assign scale_down = {tap_shift_r - spow_ref_r, 1'b0};
  assign spow_wide  = 64'(spow_r) <<< scale_up;
  assign spow_back  = spow_wide >>> scale_up;
  assign spow_down  = spow_r >>> scale_down;

  always_comb begin
    if (spow_back != 64'(spow_r) || spow_wide > 64'(SPOW_LIM) || spow_wide < -64'(SPOW_LIM)) begin
      spow_up = (spow_r < 0) ? -SPOW_LIM : SPOW_LIM;
    end else begin
      spow_up = spow_t'(spow_wide);
    end
    if (spow_ref_r > tap_shift_r) begin
      spow_scaled = spow_up;
    end else begin
      spow_scaled = spow_down;
    end
  end

  // ---------------------------------------------------------------------------
  // MAC requests
  // ---------------------------------------------------------------------------
  // FLL products Ir*Q, Qr*I, Ir*I and Qr*Q on tags 0 to 3, the DLL power
  // normalizer on tag 4 and the squares of E, L, P and AUX on tags 5 to 12
  function automatic int pow_tap(input logic [1:0] k);
    case (k)
      2'd0:    return TAP_E;
      2'd1:    return TAP_L;
      2'd2:    return TAP_P;
      default: return TAP_AUX;
    endcase
  endfunction

  logic signed [NORM_W-1:0] pow_value;

  assign pow_value = norm_r[2*pow_tap(i_idx[2:1])+int'(i_idx[0])];

  always_comb begin
    o_mac = '0;
    case (i_seq)
      SQ_CORD_ISSUE: begin
        if (ref_valid_r) begin
          o_mac.valid = 1'b1;
          o_mac.tag   = i_idx;
          case (i_idx[1:0])
            2'd0: begin
              o_mac.a = MAC_A_W'(ref_i_r);
              o_mac.b = MAC_B_W'(norm_r[2*TAP_P+1]);
            end
            2'd1: begin
              o_mac.a = MAC_A_W'(ref_q_r);
              o_mac.b = MAC_B_W'(norm_r[2*TAP_P]);
            end
            2'd2: begin
              o_mac.a = MAC_A_W'(ref_i_r);
              o_mac.b = MAC_B_W'(norm_r[2*TAP_P]);
            end
            default: begin
              o_mac.a = MAC_A_W'(ref_q_r);
              o_mac.b = MAC_B_W'(norm_r[2*TAP_P+1]);
            end
          endcase
        end
      end
      SQ_POW_ISSUE: begin
        o_mac.valid = 1'b1;
        o_mac.a     = MAC_A_W'(pow_value);
        o_mac.b     = MAC_B_W'(pow_value);
        o_mac.tag   = 4'd5 + i_idx;
      end
      SQ_DLL_MUL: begin
        o_mac.valid = 1'b1;
        o_mac.a     = MAC_A_W'(spow_r);
        o_mac.b     = mac_ub(32'(11'd1024 - i_cfg.spacing1));
        o_mac.shift = 6'd10;
        o_mac.tag   = 4'd4;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Divider requests
  // ---------------------------------------------------------------------------
  logic [POW_W-1:0] dll_mag;
  logic             dll_go;

  assign dll_mag = (dll_num_r < 0) ? POW_W'(-dll_num_r) : POW_W'(dll_num_r);
  assign dll_go  = (spow_r > 0) && (i_mres[4] > 0);

  always_comb begin
    o_div = '0;
    case (i_seq)
      SQ_GROUP: begin
        o_div.start    = wait_align_r && tracking && !i_dump.ev.partial;
        o_div.dividend = 64'(i_dump.ev.sec_idx[0]);
        o_div.divisor  = DIV_D_W'(i_periods);
        o_div.bits     = 7'(SEC_W);
      end
      SQ_DLL_DIV: begin
        o_div.start    = i_mac_idle && dll_go;
        o_div.dividend = 64'(dll_mag) << 14;
        o_div.divisor  = DIV_D_W'(i_mres[4]);
        o_div.bits     = 7'(EC_W - 1);
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r  <= 1'b0;
      wait_align_r <= 1'b0;
      spow_valid_r <= 1'b0;
      half_skip_r  <= 1'b0;
    end else begin
      // Result capture
      if (cord_out_valid) begin
        if (cord_out_tag == 3'd5) begin
          ef_r <= cord_angle;
        end else begin
          mag_r[cord_out_tag[1:0]] <= cord_mag;
          if (cord_out_tag == '0) ep_r <= half_skip_r ? '0 : cord_angle;
        end
      end

      case (i_seq)
        SQ_IDLE: begin
          if (i_start) begin
            ref_valid_r  <= i_state.ref_valid;
            ref_i_r      <= i_state.ref_i;
            ref_q_r      <= i_state.ref_q;
            wait_align_r <= i_state.wait_align;
            group_r      <= i_state.group;
            sums_r       <= i_state.sums;
            bj_cnt_r     <= i_state.bj_cnt;
            spow_valid_r <= i_state.spow_valid;
            spow_ref_r   <= i_state.spow_ref;
            spow_r       <= i_state.spow;
            half_check_r <= i_state.half_check;
            half_skip_r  <= i_state.half_skip;
            half_r       <= 1'b0;
            update_r     <= 1'b0;
            jump_r       <= 1'b0;
            jump_up_r    <= 1'b0;
            ef_r         <= '0;
            ec_r         <= '0;
          end
        end

        SQ_GROUP: begin
          if (i_dump.ev.partial) begin
            wait_align_r <= 1'b1;
            ref_valid_r  <= 1'b0;
            spow_valid_r <= 1'b0;
            group_r      <= '0;
            sums_r       <= '0;
          end else if (!tracking) begin
            taps_r   <= dump_taps;
            update_r <= 1'b1;
          end else if (!wait_align_r) begin
            if (group_done) begin
              taps_r   <= group_sum;
              update_r <= 1'b1;
              sums_r   <= '0;
              group_r  <= '0;
            end else begin
              sums_r  <= group_sum;
              group_r <= group_r + 1'b1;
            end
          end
        end

        SQ_ALIGN: begin
          if (i_div_done && i_div_r == '0) begin
            wait_align_r <= 1'b0;
            group_r      <= '0;
            sums_r       <= '0;
          end
        end

        SQ_NORM_SCAN: begin
          shift_r     <= norm_shift(tap_or);
          tap_shift_r <= SREF_W'(norm_shift(tap_or));
        end

        SQ_NORM_SHIFT: begin
          for (int k = 0; k < 2 * TAP_SUMS; k++) begin
            norm_r[k] <= NORM_W'(taps_r[k] >>> shift_r);
          end
        end

        // half-cycle check on the folded prompt
        SQ_CORD_ISSUE: begin
          if (i_idx == '0) half_r <= half_check_r && (norm_r[2*TAP_P] < 0);
        end

        SQ_FLL_SCAN: begin
          cross_r <= i_mres[0] - i_mres[1];
          dot_r   <= i_mres[2] + i_mres[3];
        end

        SQ_FLL_NORM: begin
          shift_r <= norm_shift(abs64(cross_r) | abs64(dot_r));
        end

        // tap powers, bump-jump counter
        SQ_DLL_PREP: begin
          pow_e_r <= POW_W'(i_mres[5] + i_mres[6]);
          pow_l_r <= POW_W'(i_mres[7] + i_mres[8]);
          pow_p_r <= POW_W'(i_mres[9] + i_mres[10]);
          pow_n_r <= POW_W'(i_mres[11] + i_mres[12]);
          if (bj_run) begin
            bj_cnt_r <= bj_next;
            if (bj_next == BJ_W'(i_cfg.bj_limit)) begin
              jump_r    <= 1'b1;
              jump_up_r <= 1'b1;
              bj_cnt_r  <= '0;
            end else if (bj_next == -BJ_W'(i_cfg.bj_limit)) begin
              jump_r    <= 1'b1;
              jump_up_r <= 1'b0;
              bj_cnt_r  <= '0;
            end
          end
        end

        // early-minus-late power, prompt signal power, rescaled estimate
        SQ_DLL_POW: begin
          dll_num_r     <= $signed({1'b0, pow_e_r}) - $signed({1'b0, pow_l_r});
          power_r       <= $signed({1'b0, pow_p_r}) - $signed({1'b0, pow_n_r});
          spow_scaled_r <= spow_scaled;
        end

        SQ_DLL_DIFF: begin
          spow_diff_r <= (SPOW_W + 1)'(power_r) - (SPOW_W + 1)'(spow_scaled_r);
        end

        SQ_DLL_FILT: begin
          spow_valid_r <= 1'b1;
          spow_ref_r   <= tap_shift_r;
          if (spow_valid_r) begin
            spow_r <= spow_scaled_r + spow_t'(spow_diff_r >>> SPOW_K);
          end else begin
            spow_r <= spow_t'(power_r);
          end
        end

        SQ_DLL_WAIT: begin
          if (!i_div_busy && !i_div_start) begin
            if (!dll_go) begin
              ec_r <= '0;
            end else if (dll_num_r < 0) begin
              ec_r <= -i_div_q;
            end else begin
              ec_r <= i_div_q;
            end
          end
        end

        // The prompts of a half-cycle step and of the update after it are no FLL reference
        SQ_CLAMP: begin
          ref_valid_r  <= !half_r && !half_skip_r;
          ref_i_r      <= norm_r[2*TAP_P];
          ref_q_r      <= norm_r[2*TAP_P+1];
          half_skip_r  <= half_r;
          half_check_r <= 1'b0;
        end

        // Leaving stage 1 for a four-quadrant stage arms the half-cycle check
        SQ_STAGE: begin
          if (i_stage_change) begin
            ref_valid_r <= 1'b0;
            spow_valid_r <= 1'b0;
            half_check_r <= (i_stage == STAGE_PULL) && !i_dump.lock.lol_new
                            && (i_cfg.pair | i_cfg.pilot);
          end
          if (i_stage_change || i_dump.lock.sync_valid) begin
            wait_align_r <= 1'b1;
            group_r      <= '0;
            sums_r       <= '0;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_update     = update_r;
  assign o_tracking   = tracking;
  assign o_group_done = group_done;
  assign o_cord_idle  = (cord_pend_r == '0) && !cord_valid;
  assign o_jump       = jump_r;
  assign o_jump_up    = jump_up_r;
  assign o_ep         = ep_r;
  assign o_ef         = ef_r;
  assign o_ec         = ec_r;
  assign o_ref_valid  = ref_valid_r;
  assign o_ref_i      = ref_i_r;
  assign o_ref_q      = ref_q_r;
  assign o_wait_align = wait_align_r;
  assign o_group      = group_r;
  assign o_sums       = sums_r;
  assign o_bj_cnt     = bj_cnt_r;
  assign o_spow_valid = spow_valid_r;
  assign o_spow_ref   = spow_ref_r;
  assign o_spow       = spow_r;
  assign o_half_check = half_check_r;
  assign o_half_skip  = half_skip_r;
  assign o_half       = half_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cord_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cord_pend_r <= 3'(CORD_TAPS + 1))
  else $error("CORDIC results outstanding beyond one update");

  a_tap_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq == SQ_NORM_SHIFT |-> shift_r < 7'(1 << SREF_W))
  else $error("normalization shift beyond the stored width");

  a_code_error_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ec_r <= EC_W'(EC_MAX)) && (ec_r >= -EC_W'(EC_MAX)))
  else $error("code error beyond two chips");

  a_half_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq == SQ_CLAMP |-> !(half_r && half_skip_r))
  else $error("half-cycle step on the update after a step");

  a_power_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq == SQ_DLL_POW |-> (pow_e_r <= POW_LIM) && (pow_l_r <= POW_LIM) && (pow_p_r <= POW_LIM)
      && (pow_n_r <= POW_LIM))
  else $error("tap power beyond two squares of 2^22");

  a_flags_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |=> !ref_valid_r && !wait_align_r && !spow_valid_r && !half_skip_r)
  else $error("discriminator flags not reset");
`endif

endmodule
