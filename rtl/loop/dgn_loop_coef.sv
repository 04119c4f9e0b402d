// =============================================================================
// dgn_loop_coef.sv : pull-in stage and loop filter coefficients
// =============================================================================

module dgn_loop_coef
  import dgn_pkg::*;
  import dgn_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input seq_e       i_seq,
    input logic [3:0] i_idx,
    input logic       i_start,
    input logic       i_batch_go,
    input logic       i_mac_idle,

    // Only a few fields of the settings, state and lock words are read
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_cfg_t   i_cfg,
    input loop_state_t i_state,
    input lock_state_t i_lock,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        i_write,
    input logic        i_update,

    input mac_bank_t              i_mres,
    input logic                   i_div_busy,
    input logic      [COEF_W-1:0] i_div_q,

    output stage_e         o_stage,
    output logic     [7:0] o_updates,
    output logic           o_stage_change,
    output logic           o_coef_valid,
    output logic     [9:0] o_periods,
    output coef_t          o_coef,
    output mac_req_t       o_mac,
    output div_req_t       o_div
);

  // ---------------------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------------------
  stage_e            stage_r;
  logic   [     7:0] updates_r;
  logic              coef_valid_r;
  coef_t             coef_r;
  logic   [    31:0] n_r;

  // ---------------------------------------------------------------------------
  // Stage settings
  // ---------------------------------------------------------------------------
  logic   [BW_W-1:0] bw_pll;
  logic   [BW_W-1:0] bw_fll;
  logic   [BW_W-1:0] bw_dll;
  logic   [     4:0] stage_acc;
  logic   [     9:0] periods;

  always_comb begin
    case (stage_r)
      STAGE_FLL: begin
        bw_pll    = '0;
        bw_fll    = i_cfg.fll_bw_pull;
        bw_dll    = i_cfg.dll_bw_pull;
        stage_acc = 5'd1;
      end
      STAGE_PULL: begin
        bw_pll    = i_cfg.pll_bw_pull;
        bw_fll    = i_cfg.fll_bw_aid;
        bw_dll    = i_cfg.dll_bw_pull;
        stage_acc = 5'd1;
      end
      STAGE_AIDED: begin
        bw_pll    = i_cfg.pll_bw;
        bw_fll    = i_cfg.fll_bw_aid;
        bw_dll    = i_cfg.dll_bw;
        stage_acc = i_cfg.track_acc;
      end
      default: begin
        bw_pll    = i_cfg.pll_bw;
        bw_fll    = '0;
        bw_dll    = i_cfg.dll_bw;
        stage_acc = i_cfg.track_acc;
      end
    endcase
  end

  assign periods = 10'(i_cfg.integ) * 10'(stage_acc);

  // ---------------------------------------------------------------------------
  // Stage change
  // ---------------------------------------------------------------------------
  logic   [7:0] updates_inc;
  logic         stage_move;
  logic         fall_back;
  stage_e       stage_new;

  assign updates_inc = (updates_r == 8'hFF) ? 8'hFF : updates_r + 1'b1;

  // Loss of lock returns a channel past the FLL stage to FLL-assisted pull-in,
  // with or without a loop update at this dump
  assign fall_back   = i_lock.lol_new && (stage_r != STAGE_FLL);

  always_comb begin
    stage_move = 1'b0;
    stage_new  = stage_r;
    case (stage_r)
      STAGE_FLL: begin
        if (updates_inc >= i_cfg.fll_len) begin
          stage_move = 1'b1;
          stage_new  = STAGE_PULL;
        end
      end
      STAGE_PULL: begin
        if (updates_inc >= i_cfg.pll_len
            && (i_cfg.no_sync || i_lock.bit_sync || i_lock.sec_sync)) begin
          stage_move = 1'b1;
          stage_new  = i_cfg.lock_use ? STAGE_AIDED : STAGE_TRACK;
        end
      end
      STAGE_AIDED: begin
        if (i_lock.pll_lock) begin
          stage_move = 1'b1;
          stage_new  = STAGE_TRACK;
        end
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] sat32(input mac_word_t v);
    if (v < 0) return '0;
    if (v > mac_word_t'(64'h0000_0000_FFFF_FFFF)) return '1;
    return v[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Loop constants
  // ---------------------------------------------------------------------------
  // Coefficient constants per slot: kp1, kp2, kp3, kf1, kf2, kd1, kd2
  logic [31:0] coef_c[7];
  logic [ 3:0] coef_x[7];

  always_comb begin
    coef_c[0] = i_cfg.pll3 ? C_B3 : C_A2;
    coef_c[1] = i_cfg.pll3 ? C_A3 : C_ONE;
    coef_c[2] = i_cfg.pll3 ? C_ONE : '0;
    coef_c[3] = i_cfg.pll3 ? C_A2 : C_ONE;
    coef_c[4] = i_cfg.pll3 ? C_ONE : '0;
    coef_c[5] = i_cfg.dll2 ? C_A2 : C_ONE;
    coef_c[6] = i_cfg.dll2 ? C_ONE : '0;
    coef_x[0] = 4'd3;
    coef_x[1] = 4'd6;
    coef_x[2] = 4'd9;
    coef_x[3] = 4'd4;
    coef_x[4] = 4'd7;
    coef_x[5] = 4'd5;
    coef_x[6] = 4'd8;
  end

  // Result tags of the coefficient products
  localparam logic [3:0] TAG_CX[7] = '{4'd10, 4'd11, 4'd12, 4'd13, 4'd14, 4'd0, 4'd1};

  logic [BW_W-1:0] bw_sel;
  logic [    31:0] g_sel;
  logic [     1:0] loop_sel;

  assign loop_sel = i_idx[1:0];

  always_comb begin
    case (loop_sel)
      2'd0: begin
        bw_sel = bw_pll;
        g_sel  = i_cfg.pll3 ? G_PLL3 : G_PLL2;
      end
      2'd1: begin
        bw_sel = bw_fll;
        g_sel  = i_cfg.pll3 ? G_PLL2 : G_FOUR;
      end
      default: begin
        bw_sel = bw_dll;
        g_sel  = i_cfg.dll2 ? G_PLL2 : G_FOUR;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // MAC requests
  // ---------------------------------------------------------------------------
  always_comb begin
    o_mac = '0;
    case (i_seq)
      SQ_COEF_N: begin
        o_mac.valid = 1'b1;
        if (i_idx == 4'd3) begin
          o_mac.a   = mac_ua(48'(periods));
          o_mac.b   = mac_ub(32'(i_cfg.nc));
          o_mac.tag = 4'd15;
        end else begin
          o_mac.a   = mac_ua(48'(bw_sel));
          o_mac.b   = mac_ub(32'(i_cfg.tc));
          o_mac.tag = i_idx;
        end
      end
      SQ_COEF_BT: begin
        o_mac.valid = 1'b1;
        o_mac.a     = mac_ua(48'(sat32(i_mres[i_idx])));
        o_mac.b     = mac_ub(32'(periods));
        o_mac.tag   = i_idx;
      end
      SQ_COEF_X: begin
        o_mac.valid = 1'b1;
        o_mac.a     = mac_ua(48'(sat32(i_mres[i_idx])));
        o_mac.b     = mac_ub(g_sel);
        o_mac.shift = 6'd24;
        o_mac.tag   = 4'd3 + i_idx;
      end
      SQ_COEF_X2: begin
        o_mac.valid = 1'b1;
        o_mac.a     = mac_ua(48'(sat32(i_mres[4'd3+i_idx])));
        o_mac.b     = mac_ub(sat32(i_mres[4'd3+i_idx]));
        o_mac.shift = 6'd30;
        o_mac.tag   = 4'd6 + i_idx;
      end
      SQ_COEF_X3: begin
        o_mac.valid = 1'b1;
        o_mac.a     = mac_ua(48'(sat32(i_mres[6])));
        o_mac.b     = mac_ub(sat32(i_mres[3]));
        o_mac.shift = 6'd30;
        o_mac.tag   = 4'd9;
      end
      SQ_COEF_CX: begin
        o_mac.valid = 1'b1;
        o_mac.a     = mac_ua(48'(coef_c[i_idx[2:0]]));
        o_mac.b     = mac_ub(sat32(i_mres[coef_x[i_idx[2:0]]]));
        o_mac.shift = 6'd30;
        o_mac.tag   = TAG_CX[i_idx[2:0]];
      end
      default: begin
      end
    endcase
    if (!i_batch_go
        && i_seq inside {SQ_COEF_BT, SQ_COEF_X, SQ_COEF_X2, SQ_COEF_X3, SQ_COEF_CX}) begin
      o_mac.valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Divider request
  // ---------------------------------------------------------------------------
  logic [31:0] cx_now;

  assign cx_now = sat32(i_mres[TAG_CX[i_idx[2:0]]]);

  always_comb begin
    o_div = '0;
    if (i_seq == SQ_COEF_DIV) begin
      o_div.start    = i_mac_idle && (cx_now != '0);
      o_div.dividend = 64'(cx_now) << 26;
      o_div.divisor  = DIV_D_W'(n_r);
      o_div.bits     = 7'd48;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage and coefficients
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r      <= STAGE_FLL;
      coef_valid_r <= 1'b0;
    end else begin
      case (i_seq)
        SQ_IDLE: begin
          if (i_start) begin
            stage_r      <= i_state.stage;
            updates_r    <= i_state.updates;
            coef_valid_r <= i_state.coef_valid;
            coef_r       <= i_state.coef;
          end
        end

        SQ_CHECK: begin
          if (!coef_valid_r && i_write) begin
            coef_r       <= '0;
            coef_valid_r <= 1'b1;
          end
        end

        SQ_COEF_X3: begin
          n_r <= i_mres[15][31:0];
        end

        SQ_COEF_WAIT: begin
          if (!i_div_busy) begin
            case (i_idx[2:0])
              3'd0:    coef_r.kp1 <= (cx_now == '0) ? '0 : i_div_q;
              3'd1:    coef_r.kp2 <= (cx_now == '0) ? '0 : i_div_q;
              3'd2:    coef_r.kp3 <= (cx_now == '0) ? '0 : i_div_q;
              3'd3:    coef_r.kf1 <= (cx_now == '0) ? '0 : i_div_q;
              3'd4:    coef_r.kf2 <= (cx_now == '0) ? '0 : i_div_q;
              3'd5:    coef_r.kd1 <= (cx_now == '0) ? '0 : i_div_q;
              default: coef_r.kd2 <= (cx_now == '0) ? '0 : i_div_q;
            endcase
          end
        end

        SQ_STAGE: begin
          if (fall_back) begin
            stage_r      <= STAGE_PULL;
            updates_r    <= '0;
            coef_valid_r <= 1'b0;
          end else if (i_update) begin
            updates_r <= updates_inc;
            if (stage_move) begin
              stage_r      <= stage_new;
              updates_r    <= '0;
              coef_valid_r <= 1'b0;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign o_stage        = stage_r;
  assign o_updates      = updates_r;
  assign o_stage_change = fall_back || (i_update && stage_move);
  assign o_coef_valid   = coef_valid_r;
  assign o_periods      = periods;
  assign o_coef         = coef_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_coef_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq inside {SQ_COEF_CX, SQ_COEF_DIV, SQ_COEF_WAIT} |-> i_idx <= 4'd6)
  else $error("coefficient slot index out of range");
  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq == SQ_STAGE && !fall_back |=> stage_r >= $past(
      stage_r
  ))
  else $error("stage moved back without a loss of lock");
  a_fall_back_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq == SQ_STAGE && fall_back |=> stage_r == STAGE_PULL)
  else $error("loss of lock left the channel outside stage 1");
  a_flags_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> stage_r == STAGE_FLL && !coef_valid_r)
  else $error("stage and coefficient flag not reset");
`endif

endmodule
