// =============================================================================
// dgn_loop_core.sv : per-dump sequencer, loop filter and result
// =============================================================================

module dgn_loop_core
  import dgn_pkg::*;
  import dgn_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_start,
    input lock_event_t i_dump,
    input logic        i_active,
    input loop_cfg_t   i_cfg,
    input loop_state_t i_state,

    output logic         o_done,
    output logic         o_emit,
    output logic         o_write,
    output loop_state_t  o_state,
    output loop_update_t o_upd
);

  typedef logic signed [STATE_W-1:0] st_t;

  // Filter part of the loop state
  typedef struct packed {
    session_t    session;
    gen_t        gen;
    st_t         acc;
    st_t         vel;
    st_t         vel_c;
    logic [31:0] carr_seed;
    logic [31:0] code_seed;
    logic [31:0] carr_last;
    logic [31:0] code_last;
  } filt_state_t;

  // ---------------------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------------------
  seq_e                seq_r;
  seq_e                seq_nxt;
  lock_event_t         dump_r;
  loop_cfg_t           cfg_r;
  filt_state_t         st_r;
  loop_update_t        upd_r;
  logic                emit_r;
  logic                write_r;
  logic         [ 3:0] idx_r;
  logic         [ 3:0] mac_pend_r;
  mac_bank_t           mres_r;
  st_t                 t_r        [7];
  st_t                 vel_pre_r;
  logic signed  [31:0] dc_r;
  logic signed  [34:0] code_raw_r;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic st_t round16(input st_t v);
    logic signed [STATE_W:0] w;
    w = (STATE_W + 1)'(v) + (STATE_W + 1)'(1 <<< 15);
    return st_t'(w >>> 16);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage and coefficients
  // ---------------------------------------------------------------------------
  logic                   batch_go;
  logic                   update;
  logic                   mac_idle;
  stage_e                 stage;
  logic     [        7:0] updates;
  logic                   stage_change;
  logic                   coef_valid;
  logic     [        9:0] periods;
  coef_t                  coef;
  mac_req_t               coef_mac;
  div_req_t               coef_div;
  logic                   div_start;
  logic                   div_busy;
  logic                   div_done;
  logic     [DIV_Q_W-1:0] div_q;
  logic     [DIV_D_W-1:0] div_r;

  // A batch waits for the previous batch's results before its first issue
  assign batch_go = (idx_r != '0) || (mac_pend_r == '0);
  assign mac_idle = (mac_pend_r == '0);

  dgn_loop_coef u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_seq         (seq_r),
      .i_idx         (idx_r),
      .i_start       (i_start),
      .i_batch_go    (batch_go),
      .i_mac_idle    (mac_idle),
      .i_cfg         (cfg_r),
      .i_state       (i_state),
      .i_lock        (dump_r.lock),
      .i_write       (write_r),
      .i_update      (update),
      .i_mres        (mres_r),
      .i_div_busy    (div_busy),
      .i_div_q       (div_q[COEF_W-1:0]),
      .o_stage       (stage),
      .o_updates     (updates),
      .o_stage_change(stage_change),
      .o_coef_valid  (coef_valid),
      .o_periods     (periods),
      .o_coef        (coef),
      .o_mac         (coef_mac),
      .o_div         (coef_div)
  );

  // ---------------------------------------------------------------------------
  // Discriminators
  // ---------------------------------------------------------------------------
  logic                     tracking;
  logic                     group_done;
  logic                     cord_idle;
  logic                     jump;
  logic                     jump_up;
  logic signed [ ERR_W-1:0] ep;
  logic signed [ ERR_W-1:0] ef;
  logic signed [  EC_W-1:0] ec;
  logic                     ref_valid;
  logic signed [NORM_W-1:0] ref_i;
  logic signed [NORM_W-1:0] ref_q;
  logic                     wait_align;
  logic        [       4:0] group;
  tsums_t                   sums;
  logic signed [  BJ_W-1:0] bj_cnt;
  logic                     spow_valid;
  logic        [SREF_W-1:0] spow_ref;
  logic signed [SPOW_W-1:0] spow;
  logic                     half_check;
  logic                     half_skip;
  logic                     half;
  mac_req_t                 disc_mac;
  div_req_t                 disc_div;

  dgn_loop_disc u_disc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_seq         (seq_r),
      .i_idx         (idx_r),
      .i_start       (i_start),
      .i_mac_idle    (mac_idle),
      .i_dump        (dump_r),
      .i_cfg         (cfg_r),
      .i_state       (i_state),
      .i_stage       (stage),
      .i_periods     (periods),
      .i_stage_change(stage_change),
      .i_mres        (mres_r[12:0]),
      .i_div_start   (div_start),
      .i_div_busy    (div_busy),
      .i_div_done    (div_done),
      .i_div_q       (div_q[EC_W-1:0]),
      .i_div_r       (div_r),
      .o_update      (update),
      .o_tracking    (tracking),
      .o_group_done  (group_done),
      .o_cord_idle   (cord_idle),
      .o_jump        (jump),
      .o_jump_up     (jump_up),
      .o_ep          (ep),
      .o_ef          (ef),
      .o_ec          (ec),
      .o_ref_valid   (ref_valid),
      .o_ref_i       (ref_i),
      .o_ref_q       (ref_q),
      .o_wait_align  (wait_align),
      .o_group       (group),
      .o_sums        (sums),
      .o_bj_cnt      (bj_cnt),
      .o_spow_valid  (spow_valid),
      .o_spow_ref    (spow_ref),
      .o_spow        (spow),
      .o_half_check  (half_check),
      .o_half_skip   (half_skip),
      .o_half        (half),
      .o_mac         (disc_mac),
      .o_div         (disc_div)
  );

  // ---------------------------------------------------------------------------
  // MAC
  // ---------------------------------------------------------------------------
  logic        [   COEF_W-1:0] coef_k        [7];
  logic signed [     EC_W-1:0] coef_e        [7];
  mac_req_t                    filt_mac;
  mac_req_t                    mac;
  logic                        mac_out_valid;
  mac_word_t                   mac_out;
  logic        [MAC_TAG_W-1:0] mac_out_tag;

  always_comb begin
    coef_k[0] = coef.kp1;
    coef_k[1] = coef.kp2;
    coef_k[2] = coef.kp3;
    coef_k[3] = coef.kf1;
    coef_k[4] = coef.kf2;
    coef_k[5] = coef.kd1;
    coef_k[6] = coef.kd2;
    coef_e[0] = EC_W'(ep);
    coef_e[1] = EC_W'(ep);
    coef_e[2] = EC_W'(ep);
    coef_e[3] = EC_W'(ef);
    coef_e[4] = EC_W'(ef);
    coef_e[5] = ec;
    coef_e[6] = ec;
  end

  // Filter products on tags 5 to 11, carrier aiding on tag 12
  always_comb begin
    filt_mac = '0;
    case (seq_r)
      SQ_FILT_ISSUE: begin
        filt_mac.valid = 1'b1;
        filt_mac.a     = mac_ua(coef_k[idx_r[2:0]]);
        filt_mac.b     = MAC_B_W'(coef_e[idx_r[2:0]]);
        filt_mac.shift = 6'd24;
        filt_mac.tag   = 4'd5 + idx_r;
      end
      SQ_AID: begin
        if (idx_r == '0) begin
          filt_mac.valid = 1'b1;
          filt_mac.a     = mac_ua(48'(cfg_r.aid_scale));
          filt_mac.b     = MAC_B_W'(dc_r);
          filt_mac.shift = 6'd32;
          filt_mac.tag   = 4'd12;
        end
      end
      default: begin
      end
    endcase
  end

  assign mac = coef_mac | disc_mac | filt_mac;

  dgn_loop_mac #(
      .TAG_W(MAC_TAG_W)
  ) u_mac (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (mac.valid),
      .i_a     (mac.a),
      .i_b     (mac.b),
      .i_shift (mac.shift),
      .i_tag   (mac.tag),
      .o_valid (mac_out_valid),
      .o_result(mac_out),
      .o_tag   (mac_out_tag)
  );

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  logic     [DIV_D_W-1:0] sync_divisor;
  div_req_t               result_div;
  div_req_t               div;

  always_comb begin
    case (idx_r[1:0])
      2'd0:    sync_divisor = DIV_D_W'(cfg_r.sec_len0);
      2'd1:    sync_divisor = DIV_D_W'(cfg_r.sec_len1);
      2'd2:    sync_divisor = DIV_D_W'(cfg_r.integ);
      default: sync_divisor = DIV_D_W'(cfg_r.data_integ);
    endcase
  end

  // Bump-jump step and index corrections
  always_comb begin
    result_div = '0;
    case (seq_r)
      SQ_BJ_DIV: begin
        result_div.start    = 1'b1;
        result_div.dividend = 64'h1_0000_0000;
        result_div.divisor  = DIV_D_W'(cfg_r.boc_ratio);
        result_div.bits     = 7'd33;
      end
      SQ_SYNC_DIV: begin
        result_div.start    = dump_r.lock.sync_valid;
        result_div.dividend = 64'(dump_r.lock.sync_delta);
        result_div.divisor  = sync_divisor;
        result_div.bits     = 7'(SEC_W);
      end
      default: begin
      end
    endcase
  end

  assign div       = coef_div | disc_div | result_div;
  assign div_start = div.start;

  dgn_loop_div u_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div.start),
      .i_dividend (div.dividend),
      .i_divisor  (div.divisor),
      .i_bits     (div.bits),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_q),
      .o_remainder(div_r)
  );

  // ---------------------------------------------------------------------------
  // Clamp of the code rate
  // ---------------------------------------------------------------------------
  logic signed [21:0] step_j;
  logic signed [34:0] clamp_lo;
  logic signed [34:0] clamp_hi;

  assign step_j   = 22'(signed'(upd_r.code_step) >>> 10);
  assign clamp_lo = (step_j < 0) ? -35'(step_j) : '0;
  assign clamp_hi = 35'sh0_FFFF_FFFF - ((step_j > 0) ? 35'(step_j) : '0);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic accepted;

  assign accepted = i_active && (i_dump.ev.session == i_state.session)
                    && (i_dump.ev.gen == i_state.gen);

  always_comb begin
    seq_nxt = seq_r;
    case (seq_r)
      SQ_IDLE:       if (i_start) seq_nxt = SQ_CHECK;
      SQ_CHECK: begin
        if (dump_r.ev.kind != EV_DUMP || !write_r) seq_nxt = SQ_DONE;
        else if (!coef_valid) seq_nxt = SQ_COEF_N;
        else seq_nxt = SQ_GROUP;
      end
      SQ_COEF_N:     if (idx_r == 4'd3) seq_nxt = SQ_COEF_BT;
      SQ_COEF_BT:    if (batch_go && idx_r == 4'd2) seq_nxt = SQ_COEF_X;
      SQ_COEF_X:     if (batch_go && idx_r == 4'd2) seq_nxt = SQ_COEF_X2;
      SQ_COEF_X2:    if (batch_go && idx_r == 4'd2) seq_nxt = SQ_COEF_X3;
      SQ_COEF_X3:    if (batch_go) seq_nxt = SQ_COEF_CX;
      SQ_COEF_CX:    if (batch_go && idx_r == 4'd6) seq_nxt = SQ_COEF_DIV;
      SQ_COEF_DIV:   if (mac_pend_r == '0) seq_nxt = SQ_COEF_WAIT;
      SQ_COEF_WAIT: begin
        if (!div_busy) seq_nxt = (idx_r == 4'd6) ? SQ_GROUP : SQ_COEF_DIV;
      end
      SQ_GROUP: begin
        if (dump_r.ev.partial) seq_nxt = SQ_SYNC_DIV;
        else if (tracking && wait_align) seq_nxt = SQ_ALIGN;
        else if (!tracking || group_done) seq_nxt = SQ_NORM_SCAN;
        else seq_nxt = SQ_SYNC_DIV;
      end
      SQ_ALIGN:      if (div_done) seq_nxt = SQ_SYNC_DIV;
      SQ_NORM_SCAN:  seq_nxt = SQ_NORM_SHIFT;
      SQ_NORM_SHIFT: seq_nxt = SQ_CORD_ISSUE;
      SQ_CORD_ISSUE: begin
        if (idx_r == 4'd3) seq_nxt = SQ_POW_ISSUE;
      end
      SQ_POW_ISSUE: begin
        if (idx_r == 4'd7) seq_nxt = ref_valid ? SQ_FLL_WAIT : SQ_CORD_WAIT;
      end
      SQ_FLL_WAIT:   if (mac_pend_r == '0) seq_nxt = SQ_FLL_SCAN;
      SQ_FLL_SCAN:   seq_nxt = SQ_FLL_NORM;
      SQ_FLL_NORM:   seq_nxt = SQ_FLL_SHIFT;
      SQ_FLL_SHIFT:  seq_nxt = SQ_CORD_WAIT;
      SQ_CORD_WAIT:  if (cord_idle && mac_pend_r == '0) seq_nxt = SQ_DLL_PREP;
      SQ_DLL_PREP:   seq_nxt = SQ_DLL_POW;
      SQ_DLL_POW:    seq_nxt = SQ_DLL_DIFF;
      SQ_DLL_DIFF:   seq_nxt = SQ_DLL_FILT;
      SQ_DLL_FILT:   seq_nxt = SQ_DLL_MUL;
      SQ_DLL_MUL:    seq_nxt = SQ_DLL_DIV;
      SQ_DLL_DIV:    if (mac_pend_r == '0) seq_nxt = SQ_DLL_WAIT;
      SQ_DLL_WAIT: begin
        if (!div_busy && !div_start) seq_nxt = jump ? SQ_BJ_DIV : SQ_FILT_ISSUE;
      end
      SQ_BJ_DIV:     seq_nxt = SQ_BJ_WAIT;
      SQ_BJ_WAIT:    if (div_done) seq_nxt = SQ_FILT_ISSUE;
      SQ_FILT_ISSUE: if (idx_r == 4'd6) seq_nxt = SQ_FILT_WAIT;
      SQ_FILT_WAIT:  if (mac_pend_r == '0) seq_nxt = SQ_COMB1;
      SQ_COMB1:      seq_nxt = SQ_COMB2;
      SQ_COMB2:      seq_nxt = SQ_COMB3;
      SQ_COMB3:      seq_nxt = SQ_COMB4;
      SQ_COMB4:      seq_nxt = SQ_AID;
      SQ_AID:        if (idx_r != '0 && mac_pend_r == '0) seq_nxt = SQ_CODE;
      SQ_CODE:       seq_nxt = SQ_CLAMP;
      SQ_CLAMP:      seq_nxt = SQ_SYNC_DIV;
      SQ_SYNC_DIV:   seq_nxt = dump_r.lock.sync_valid ? SQ_SYNC_WAIT : SQ_STAGE;
      SQ_SYNC_WAIT: begin
        if (div_done) seq_nxt = (idx_r == 4'd3) ? SQ_STAGE : SQ_SYNC_DIV;
      end
      SQ_STAGE:      seq_nxt = SQ_DONE;
      SQ_DONE:       seq_nxt = SQ_IDLE;
      default:       seq_nxt = SQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= SQ_IDLE;
    end else begin
      seq_r <= seq_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue index and pending count
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idx_r      <= '0;
      mac_pend_r <= '0;
    end else begin
      mac_pend_r <= mac_pend_r + 4'(mac.valid) - 4'(mac_out_valid);
      if (seq_nxt != seq_r) begin
        if ((seq_r == SQ_COEF_WAIT && seq_nxt == SQ_COEF_DIV)
            || (seq_r == SQ_SYNC_WAIT && seq_nxt == SQ_SYNC_DIV)) begin
          idx_r <= idx_r + 1'b1;
        end else if ((seq_r == SQ_COEF_DIV && seq_nxt == SQ_COEF_WAIT)
                     || (seq_r == SQ_SYNC_DIV && seq_nxt == SQ_SYNC_WAIT)) begin
          idx_r <= idx_r;
        end else begin
          idx_r <= '0;
        end
      end else if (seq_r == SQ_AID) begin
        idx_r <= 4'd1;
      end else if (seq_r == SQ_POW_ISSUE) begin
        idx_r <= idx_r + 1'b1;
      end else if (batch_go && seq_r inside {SQ_COEF_N, SQ_COEF_BT, SQ_COEF_X, SQ_COEF_X2,
                                             SQ_COEF_CX, SQ_CORD_ISSUE, SQ_FILT_ISSUE}) begin
        idx_r <= idx_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (mac_out_valid) begin
      mres_r[mac_out_tag] <= mac_out;
    end

    case (seq_r)
      SQ_IDLE: begin
        if (i_start) begin
          dump_r         <= i_dump;
          cfg_r          <= i_cfg;
          st_r.session   <= i_state.session;
          st_r.gen       <= i_state.gen;
          st_r.acc       <= i_state.acc;
          st_r.vel       <= i_state.vel;
          st_r.vel_c     <= i_state.vel_c;
          st_r.carr_seed <= i_state.carr_seed;
          st_r.code_seed <= i_state.code_seed;
          st_r.carr_last <= i_state.carr_last;
          st_r.code_last <= i_state.code_last;
          emit_r         <= (i_dump.ev.kind == EV_DUMP);
          write_r        <= accepted && (i_dump.ev.kind == EV_DUMP);
          upd_r          <= '0;
        end
      end

      SQ_CHECK: begin
        upd_r.channel <= dump_r.ev.channel;
        upd_r.session <= dump_r.ev.session;
        upd_r.gen     <= dump_r.ev.gen;
      end

      SQ_BJ_WAIT: begin
        if (div_done) begin
          if (div_q > 64'h7FFF_FFFF) begin
            upd_r.code_step <= jump_up ? 32'h7FFF_FFFF : 32'h8000_0001;
          end else begin
            upd_r.code_step <= jump_up ? div_q[31:0] : -div_q[31:0];
          end
        end
      end

      SQ_FILT_WAIT: begin
        if (mac_pend_r == '0) begin
          for (int k = 0; k < 7; k++) begin
            t_r[k] <= st_t'(mres_r[5+k]);
          end
        end
      end

      SQ_COMB1: begin
        st_r.acc   <= st_r.acc + t_r[2] + t_r[4];
        st_r.vel_c <= st_r.vel_c + t_r[6];
      end

      SQ_COMB2: begin
        vel_pre_r <= st_r.vel + st_r.acc + t_r[1];
      end

      SQ_COMB3: begin
        st_r.vel <= vel_pre_r + t_r[3];
        t_r[6]   <= st_r.vel_c + t_r[5];
      end

      SQ_COMB4: begin
        dc_r <= 32'(round16(st_r.vel + t_r[0]));
      end

      SQ_AID: begin
        if (idx_r == '0) begin
          st_r.carr_last <= st_r.carr_seed + dc_r;
        end
      end

      SQ_CODE: begin
        code_raw_r <= 35'(st_r.code_seed) + 35'(mres_r[12]) + 35'(round16(t_r[6]));
      end

      SQ_CLAMP: begin
        if (code_raw_r < clamp_lo) begin
          st_r.code_last <= clamp_lo[31:0];
        end else if (code_raw_r > clamp_hi) begin
          st_r.code_last <= clamp_hi[31:0];
        end else begin
          st_r.code_last <= code_raw_r[31:0];
        end
      end

      SQ_SYNC_WAIT: begin
        if (div_done) begin
          case (idx_r[1:0])
            2'd0:    upd_r.sec_delta[0] <= div_r[SEC_W-1:0];
            2'd1:    upd_r.sec_delta[1] <= cfg_r.pair ? div_r[SEC_W-1:0] : '0;
            2'd2:    upd_r.integ_delta[0] <= div_r[INTEG_W-1:0];
            default: upd_r.integ_delta[1] <= cfg_r.pair ? div_r[INTEG_W-1:0] : '0;
          endcase
        end
      end

      SQ_STAGE: begin
        if (write_r && (update || dump_r.lock.sync_valid || jump)) begin
          upd_r.apply     <= 1'b1;
          upd_r.carr_rate <= st_r.carr_last;
          upd_r.code_rate <= st_r.code_last;
          upd_r.sync      <= dump_r.lock.sync_valid;
          upd_r.half_step <= half;
        end
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    o_state.session    = st_r.session;
    o_state.gen        = st_r.gen;
    o_state.stage      = stage;
    o_state.updates    = updates;
    o_state.coef_valid = coef_valid;
    o_state.coef       = coef;
    o_state.acc        = st_r.acc;
    o_state.vel        = st_r.vel;
    o_state.vel_c      = st_r.vel_c;
    o_state.carr_seed  = st_r.carr_seed;
    o_state.code_seed  = st_r.code_seed;
    o_state.carr_last  = st_r.carr_last;
    o_state.code_last  = st_r.code_last;
    o_state.ref_valid  = ref_valid;
    o_state.ref_i      = ref_i;
    o_state.ref_q      = ref_q;
    o_state.wait_align = wait_align;
    o_state.group      = group;
    o_state.sums       = sums;
    o_state.bj_cnt     = bj_cnt;
    o_state.spow_valid = spow_valid;
    o_state.spow_ref   = spow_ref;
    o_state.spow       = spow;
    o_state.half_check = half_check;
    o_state.half_skip  = half_skip;
  end

  assign o_done  = (seq_r == SQ_DONE);
  assign o_emit  = emit_r;
  assign o_write = write_r;
  assign o_upd   = upd_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> seq_r == SQ_IDLE)
  else $error("dump started while the sequencer is busy");
  a_mac_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mac_pend_r <= 4'd8)
  else $error("MAC results outstanding beyond the issue window");
  a_div_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy)
  else $error("divider started while busy");
  a_no_apply_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (seq_r == SQ_DONE && !write_r) |-> !upd_r.apply)
  else $error("result applied for a dump that was not accepted");
  a_mac_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {coef_mac != '0, disc_mac != '0, filt_mac != '0}
  ))
  else $error("MAC requests overlap in the merge");
  a_div_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {coef_div != '0, disc_div != '0, result_div != '0}
  ))
  else $error("divider requests overlap in the merge");
  a_half_step_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (seq_r == SQ_DONE && upd_r.half_step) |-> upd_r.apply && update && write_r)
  else $error("half-cycle step without an accepted loop update");
  a_sync_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_r == SQ_DONE |-> upd_r.sync == (upd_r.apply && dump_r.lock.sync_valid))
  else $error("sync flag differs from an applied correction");
`endif

endmodule
