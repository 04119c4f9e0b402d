// =============================================================================
// dgn_lock.sv : lock indicators, sync and symbol buffer
// =============================================================================

module dgn_lock
  import dgn_pkg::*;
  import dgn_lock_pkg::*;
#(
    parameter int CHANNELS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_ev_valid,
    output logic   o_ev_ready,
    input  event_t i_ev,

    input  logic   i_chctl_valid,
    output logic   o_chctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the update generation is not used here
    input  chctl_t i_chctl,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        o_dump_valid,
    input  logic        i_dump_ready,
    output lock_event_t o_dump,

    output logic        o_tick_valid,
    input  logic        i_tick_ready,
    output lock_event_t o_tick,

    output logic o_sym_valid,
    input  logic i_sym_ready,
    output rec_t o_sym,

    output logic                  o_cm_req,
    output logic [CODEMEM_AW-1:0] o_cm_addr,
    input  logic                  i_cm_rvalid,
    input  logic [          63:0] i_cm_rdata
);

  localparam int ADDR_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam logic [LOG_W:0] PLI_UNITY_LOG = (LOG_W + 1)'(14 * 65536);

  typedef enum logic [4:0] {
    S_IDLE,
    S_READ,
    S_SCALE,
    S_MULT,
    S_ADD,
    S_FILT1,
    S_FILT2,
    S_SEARCH_START,
    S_SEARCH,
    S_THR1,
    S_THR2,
    S_LOG,
    S_PLI1,
    S_PLI2,
    S_CN0,
    S_SYM1,
    S_SYM2,
    S_OUT
  } state_e;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  state_e                       state_r;
  logic                         run_r;
  state_e                       state_nxt;
  logic                         dump_valid_r;
  logic                         tick_valid_r;
  logic                         sym_valid_r;

  // ---------------------------------------------------------------------------
  // Working registers of the event in hand
  // ---------------------------------------------------------------------------
  event_t                       ev_r;
  lock_cfg_t                    cfg_r;
  lock_channel_t                st_r;
  logic                         match_r;
  logic                         source_r;
  logic                         one_r;
  logic                         sign_r;
  logic          [   SEC_W-1:0] closing_r;
  logic                         window_full_r;
  logic                         bin_hit_r;
  logic                         cn0_go_r;
  logic                         sync_valid_r;
  logic          [   SEC_W-1:0] delta_r;
  logic                         emit_r;
  rec_t                         record_r;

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
  logic          [   BIN_W-1:0] other_max_r;
  logic                         freq_good_r;
  logic          [        63:0] power_sq_r;
  logic          [        31:0] thr_low_r;
  logic          [        31:0] thr_high_r;
  logic          [   LOG_W-1:0] log_fd_r;
  logic          [   LOG_W-1:0] log_fp_r;
  logic signed   [     LOG_W:0] log_diff_r;

  // ---------------------------------------------------------------------------
  // Channel RAMs
  // ---------------------------------------------------------------------------
  logic                         cfg_en;
  logic                         cfg_we;
  logic          [  ADDR_W-1:0] cfg_addr;
  lock_cfg_t                    cfg_wdata;
  lock_cfg_t                    cfg_rdata;
  logic                         st_en;
  logic                         st_we;
  logic          [  ADDR_W-1:0] st_addr;
  lock_channel_t                st_wdata;
  lock_channel_t                st_rdata;
  lock_channel_t                st_init;
  lock_channel_t                st_final;

  logic                         take_chctl;
  logic                         take_event;
  logic                         accepting;

  // nothing is accepted in reset or in the first clock after it
  assign accepting  = i_rst_n && run_r && (state_r == S_IDLE);
  assign take_chctl = accepting && i_chctl_valid;
  assign take_event = accepting && !i_chctl_valid && i_ev_valid;

  always_comb begin
    st_init           = '0;
    st_init.session   = i_chctl.session;
    st_init.sym.state = SYM_WAIT;

    st_final          = st_r;
    if (ev_r.kind == EV_TICK) begin
      st_final.cycle_slip = 1'b0;
    end
  end

  assign cfg_en = take_event || (take_chctl && i_chctl.op == CMD_CONFIGURE);
  assign cfg_we = take_chctl;
  assign cfg_addr = take_chctl ? ADDR_W'(i_chctl.channel) : ADDR_W'(i_ev.channel);
  assign cfg_wdata = cfg_from_shadow(i_chctl.shadow);

  assign st_en     = take_event || (take_chctl && i_chctl.op == CMD_START) ||
                     (state_r == S_OUT && state_nxt == S_IDLE && match_r);
  assign st_we = (state_r == S_OUT) || take_chctl;
  assign st_addr   = (state_r == S_OUT) ? ADDR_W'(ev_r.channel) :
                     take_chctl ? ADDR_W'(i_chctl.channel) : ADDR_W'(i_ev.channel);
  assign st_wdata = (state_r == S_OUT) ? st_final : st_init;

  dgn_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH(CFG_BITS)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_en   (cfg_en),
      .i_we   (cfg_we),
      .i_addr (cfg_addr),
      .i_wdata(cfg_wdata),
      .o_rdata(cfg_rdata)
  );

  dgn_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH(STATE_BITS)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (st_en),
      .i_we   (st_we),
      .i_addr (st_addr),
      .i_wdata(st_wdata),
      .o_rdata(st_rdata)
  );

  // ---------------------------------------------------------------------------
  // Secondary search and C/N0 engines
  // ---------------------------------------------------------------------------
  logic             search_start;
  logic             search_busy;
  logic             search_done;
  logic             search_unique;
  logic [SEC_W-1:0] search_rotation;
  logic             cn0_start;
  logic             cn0_done;
  logic [     15:0] cn0_value;

  assign search_start = (state_r == S_SEARCH_START) && !search_busy;
  assign cn0_start    = (state_r == S_PLI2) && cn0_go_r;

  dgn_lock_search u_search (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (search_start),
      .i_signs    (st_r.sign_bits),
      .i_first    (st_r.sign_first),
      .i_len      (cfg_r.sec_len),
      .i_base     (cfg_r.sec_base),
      .o_busy     (search_busy),
      .o_done     (search_done),
      .o_unique   (search_unique),
      .o_rotation (search_rotation),
      .o_cm_req   (o_cm_req),
      .o_cm_addr  (o_cm_addr),
      .i_cm_rvalid(i_cm_rvalid),
      .i_cm_rdata (i_cm_rdata)
  );

  dgn_lock_cn0 u_cn0 (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (cn0_start),
      .i_s2            (st_r.s2),
      .i_s4            (st_r.s4),
      .i_avg           (cfg_r.cn0_avg),
      .i_periods       (st_r.win_periods),
      .i_code_period_db(cfg_r.code_period_db),
      .o_done          (cn0_done),
      .o_cn0           (cn0_value)
  );

  // ---------------------------------------------------------------------------
  // Symbol buffer
  // ---------------------------------------------------------------------------
  sym_st_t sym_state;
  logic    sym_emit;
  rec_t    sym_record;

  dgn_lock_sym u_sym (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (state_r == S_SYM1),
      .i_source    (source_r),
      .i_cfg       (cfg_r),
      .i_ev        (ev_r),
      .i_bit_sync  (st_r.bit_sync),
      .i_sec_sync  (st_r.sec_sync),
      .i_sync_valid(sync_valid_r),
      .i_delta     (delta_r),
      .i_state     (st_r.sym),
      .o_state     (sym_state),
      .o_emit      (sym_emit),
      .o_record    (sym_record)
  );

  // ---------------------------------------------------------------------------
  // Event classification
  // ---------------------------------------------------------------------------
  logic match_now;
  logic qualify_now;
  logic source_now;

  assign match_now = (st_rdata.session == ev_r.session);
  assign qualify_now = match_now && (ev_r.kind == EV_DUMP) && !ev_r.partial;
  assign source_now  = match_now && (cfg_rdata.sym_periods != '0) &&
                       (cfg_rdata.pair ? (ev_r.kind == EV_DATA_DUMP) : (ev_r.kind == EV_DUMP));

  // ---------------------------------------------------------------------------
  // Output slots
  // ---------------------------------------------------------------------------
  logic need_dump;
  logic need_tick;
  logic slots_free;

  assign need_dump = (ev_r.kind == EV_DUMP);
  assign need_tick = (ev_r.kind == EV_TICK);
  assign slots_free = !(need_dump && dump_valid_r) && !(need_tick && tick_valid_r) &&
                      !(emit_r && sym_valid_r);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (take_event) begin
          state_nxt = S_READ;
        end
      end
      S_READ: begin
        if (!match_now || ev_r.kind == EV_TICK) begin
          state_nxt = S_OUT;
        end else if (qualify_now) begin
          state_nxt = S_SCALE;
        end else begin
          state_nxt = S_SYM1;
        end
      end
      S_SCALE:        state_nxt = S_MULT;
      S_MULT:         state_nxt = S_ADD;
      S_ADD:          state_nxt = S_FILT1;
      S_FILT1:        state_nxt = S_FILT2;
      S_FILT2:        state_nxt = window_full_r ? S_SEARCH_START : S_THR1;
      S_SEARCH_START: state_nxt = search_busy ? S_SEARCH_START : S_SEARCH;
      S_SEARCH:       state_nxt = search_done ? S_THR1 : S_SEARCH;
      S_THR1:         state_nxt = S_THR2;
      S_THR2:         state_nxt = S_LOG;
      S_LOG:          state_nxt = S_PLI1;
      S_PLI1:         state_nxt = S_PLI2;
      S_PLI2:         state_nxt = cn0_go_r ? S_CN0 : S_SYM1;
      S_CN0:          state_nxt = cn0_done ? S_SYM1 : S_CN0;
      S_SYM1:         state_nxt = S_SYM2;
      S_SYM2:         state_nxt = S_OUT;
      default: begin
        if (slots_free) begin
          state_nxt = S_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      state_r      <= S_IDLE;
      dump_valid_r <= 1'b0;
      tick_valid_r <= 1'b0;
      sym_valid_r  <= 1'b0;
    end else begin
      run_r   <= 1'b1;
      state_r <= state_nxt;

      if (state_r == S_OUT && slots_free && need_dump) begin
        dump_valid_r <= 1'b1;
      end else if (i_dump_ready) begin
        dump_valid_r <= 1'b0;
      end

      if (state_r == S_OUT && slots_free && need_tick) begin
        tick_valid_r <= 1'b1;
      end else if (i_tick_ready) begin
        tick_valid_r <= 1'b0;
      end

      if (state_r == S_OUT && slots_free && emit_r) begin
        sym_valid_r <= 1'b1;
      end else if (i_sym_ready) begin
        sym_valid_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  logic        [  SEC_W-1:0]            last_index;
  logic        [  SEC_W-1:0]            sign_next;
  logic        [   BINS-1:0][BIN_W-1:0] hist_step;
  logic                                 sign_change;
  logic        [  BIN_W-1:0]            hit_count;
  logic        [  BIN_W-1:0]            other_max;
  logic        [        4:0]            bin_index;
  logic        [    BIN_W:0]            lead_need;
  logic signed [  POWER_W:0]            fd_next;
  logic signed [  POWER_W:0]            fp_next;
  logic        [       38:0]            cross_scaled;
  logic signed [       47:0]            fd_scaled;
  logic signed [       47:0]            thr_product;
  logic                                 above;
  logic        [        3:0]            pll_count_next;
  logic        [        3:0]            fll_count_next;
  logic        [  WIN_W-1:0]            window_size;
  logic                                 restart_window;
  logic        [       15:0]            pli_mag;
  logic        [       47:0]            pli_exp;
  logic        [POWER_W-1:0]            fd_magnitude;

  assign last_index = SEC_W'(cfg_r.sec_len - 1'b1);
  assign sign_next = (st_r.sign_last == last_index) ? '0 : st_r.sign_last + 1'b1;
  assign sign_change = st_r.have_prev && st_r.prev_one && one_r &&
                      (st_r.prev_i[SCALED_W-1] != sign_r) && (closing_r < SEC_W'(BINS));

  assign bin_index = (closing_r < SEC_W'(BINS)) ? closing_r[4:0] : '0;

  always_comb begin
    hist_step = st_r.hist;
    if (st_r.hist[bin_index] == '1) begin
      for (int b = 0; b < BINS; b++) begin
        hist_step[b] = st_r.hist[b] >> 1;
      end
    end
    hist_step[bin_index] = hist_step[bin_index] + 1'b1;
  end

  assign other_max = max_other(st_r.hist, bin_index);

  assign hit_count = st_r.hist[bin_index];
  assign lead_need = (BIN_W + 1)'(other_max_r) + (BIN_W + 1)'(cfg_r.bs_margin);

  assign fd_next = st_r.have_prev ? $signed(
      {st_r.fd[POWER_W-1], st_r.fd}
  ) + (diff_d_r >>> cfg_r.pli_filter) : $signed(
      {nbd_r[31], nbd_r}
  );
  assign fp_next = st_r.have_prev ? $signed(
      {1'b0, st_r.fp}
  ) + (diff_p_r >>> cfg_r.pli_filter) : $signed(
      {1'b0, nbp_r}
  );

  assign cross_scaled = 39'(abs_cross_r) << cfg_r.fll_shift;
  assign fd_scaled = 48'(st_r.fd) <<< 14;
  assign thr_product = $signed({thr_high_r, 16'd0}) + $signed({16'd0, thr_low_r});
  assign above = fd_scaled > thr_product;

  assign pll_count_next = count_step(st_r.pll_count, above, cfg_r.lock_count);
  assign fll_count_next = count_step(st_r.fll_count, freq_good_r, cfg_r.lock_count);

  assign window_size = WIN_W'(1) << cfg_r.cn0_avg;
  assign restart_window = (st_r.win_count == '0) || (st_r.win_periods != ev_r.periods);

  assign pli_exp = exp2_fix(LOG_W'(log_diff_r));
  assign pli_mag = (pli_exp > 48'd16384) ? 16'd16384 : pli_exp[15:0];

  assign fd_magnitude = st_r.fd[POWER_W-1] ? POWER_W'(-st_r.fd) : POWER_W'(st_r.fd);


  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    case (state_r)
      S_IDLE: begin
        if (take_event) begin
          ev_r         <= i_ev;
          sync_valid_r <= 1'b0;
          delta_r      <= '0;
          emit_r       <= 1'b0;
          cn0_go_r     <= 1'b0;
        end
      end

      S_READ: begin
        cfg_r    <= cfg_rdata;
        st_r     <= st_rdata;
        match_r  <= match_now;
        source_r <= source_now;
      end

      // scaled prompt and closing index
      S_SCALE: begin
        scaled_i_r <= scale_prompt(ev_r.sums[TAP_P].i, cfg_r.prompt_shift);
        scaled_q_r <= scale_prompt(ev_r.sums[TAP_P].q, cfg_r.prompt_shift);
        sign_r     <= ev_r.sums[TAP_P].i[31];
        one_r      <= (ev_r.periods == INTEG_W'(1));
        closing_r  <= (ev_r.sec_idx[0] == '0) ? last_index : ev_r.sec_idx[0] - 1'b1;
      end

      S_MULT: begin
        ii_r      <= scaled_i_r * scaled_i_r;
        qq_r      <= scaled_q_r * scaled_q_r;
        dot_a_r   <= st_r.prev_i * scaled_i_r;
        dot_b_r   <= st_r.prev_q * scaled_q_r;
        cross_a_r <= st_r.prev_i * scaled_q_r;
        cross_b_r <= st_r.prev_q * scaled_i_r;
      end

      // powers, histogram and sign window
      S_ADD: begin
        nbd_r         <= ii_r - qq_r;
        nbp_r         <= POWER_W'(ii_r) + POWER_W'(qq_r);
        dot_r         <= 33'(dot_a_r) + 33'(dot_b_r);
        cross_r       <= 33'(cross_a_r) - 33'(cross_b_r);
        bin_hit_r     <= 1'b0;
        window_full_r <= 1'b0;

        if (cfg_r.sync_mode == SYNC_BIT && !st_r.bit_sync && sign_change) begin
          st_r.hist <= hist_step;
          bin_hit_r <= 1'b1;
        end

        if (cfg_r.sync_mode == SYNC_SEC && !st_r.sec_sync) begin
          if (!one_r) begin
            st_r.sign_count <= '0;
          end else begin
            st_r.sign_bits <= {sign_r, st_r.sign_bits[WINDOW-1:1]};
            st_r.sign_last <= closing_r;
            if (st_r.sign_count == '0 || closing_r != sign_next) begin
              st_r.sign_count <= WINDOW_CW'(1);
              st_r.sign_first <= closing_r;
            end else begin
              st_r.sign_count <= st_r.sign_count + 1'b1;
              window_full_r   <= (st_r.sign_count == WINDOW_CW'(WINDOW - 1));
            end
          end
        end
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
        other_max_r <= other_max;
      end

      // filters, frequency test, cycle slip, bit sync
      S_FILT2: begin
        st_r.fd     <= POWER_W'(fd_next);
        st_r.fp     <= POWER_W'(fp_next);
        freq_good_r <= cross_scaled < 39'(abs_dot_r);
        power_sq_r  <= {part_high_r, 32'd0} + {15'd0, part_mid_r, 17'd0} + {32'd0, part_low_r};
        if (st_r.have_prev && st_r.pll_lock && abs_cross_r > abs_dot_r) begin
          st_r.cycle_slip <= 1'b1;
        end
        if (bin_hit_r && hit_count >= cfg_r.bs_count && (BIN_W + 1)'(hit_count) >= lead_need) begin
          st_r.bit_sync <= 1'b1;
          sync_valid_r  <= 1'b1;
          delta_r       <= (closing_r == '0) ? '0 : SEC_W'(cfg_r.sec_len - SECLEN_W'(closing_r));
        end
      end

      S_SEARCH: begin
        if (search_done) begin
          st_r.sign_count <= '0;
          if (search_unique) begin
            st_r.sec_sync <= 1'b1;
            sync_valid_r  <= 1'b1;
            delta_r       <= search_rotation;
          end
        end
      end

      // threshold product, C/N0 window
      S_THR1: begin
        thr_low_r  <= 32'(cfg_r.pli_threshold) * 32'(st_r.fp[15:0]);
        thr_high_r <= 32'(cfg_r.pli_threshold) * 32'(st_r.fp[31:16]);
        if (restart_window) begin
          st_r.s2          <= S2_W'(nbp_r);
          st_r.s4          <= S4_W'(power_sq_r);
          st_r.win_count   <= WIN_W'(1);
          st_r.win_periods <= ev_r.periods;
          cn0_go_r         <= (window_size == WIN_W'(1));
        end else begin
          st_r.s2        <= st_r.s2 + S2_W'(nbp_r);
          st_r.s4        <= st_r.s4 + S4_W'(power_sq_r);
          st_r.win_count <= st_r.win_count + 1'b1;
          cn0_go_r       <= (st_r.win_count + 1'b1 == window_size);
        end
      end

      // lock counters and previous prompt
      S_THR2: begin
        st_r.pll_count <= pll_count_next;
        if (pll_count_next == cfg_r.lock_count) begin
          st_r.pll_lock <= 1'b1;
        end else if (pll_count_next == '0) begin
          st_r.pll_lock <= 1'b0;
        end
        if (st_r.have_prev) begin
          st_r.fll_count <= fll_count_next;
          if (fll_count_next == cfg_r.lock_count) begin
            st_r.fll_lock <= 1'b1;
          end else if (fll_count_next == '0) begin
            st_r.fll_lock <= 1'b0;
          end
        end
        st_r.have_prev <= 1'b1;
        st_r.prev_one  <= one_r;
        st_r.prev_i    <= scaled_i_r;
        st_r.prev_q    <= scaled_q_r;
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

      // symbol buffer
      S_SYM2: begin
        st_r.sym <= sym_state;
        emit_r   <= sym_emit;
        record_r <= sym_record;
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Output payloads
  // ---------------------------------------------------------------------------
  lock_state_t lock_fields;
  lock_event_t dump_r;
  lock_event_t tick_r;
  rec_t        sym_r;

  always_comb begin
    lock_fields = '0;
    if (match_r) begin
      lock_fields.pair       = cfg_r.pair;
      lock_fields.pll_lock   = st_r.pll_lock;
      lock_fields.fll_lock   = st_r.fll_lock;
      lock_fields.bit_sync   = st_r.bit_sync;
      lock_fields.sec_sync   = st_r.sec_sync;
      lock_fields.cycle_slip = st_r.cycle_slip;
      lock_fields.cn0        = st_r.cn0;
      lock_fields.pli        = st_r.pli;
      lock_fields.sync_delta = sync_valid_r ? delta_r : '0;
      lock_fields.sync_valid = sync_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_OUT && slots_free) begin
      if (need_dump) begin
        dump_r <= '{ev: ev_r, lock: lock_fields};
      end
      if (need_tick) begin
        tick_r <= '{ev: ev_r, lock: lock_fields};
      end
      if (emit_r) begin
        sym_r <= record_r;
      end
    end
  end

  assign o_ev_ready    = take_event;
  assign o_chctl_ready = accepting;
  assign o_dump_valid  = dump_valid_r;
  assign o_dump        = dump_r;
  assign o_tick_valid  = tick_valid_r;
  assign o_tick        = tick_r;
  assign o_sym_valid   = sym_valid_r;
  assign o_sym         = sym_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_dump_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dump_valid && !i_dump_ready |=> o_dump_valid && $stable(
      o_dump
  ));

  a_tick_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tick_valid && !i_tick_ready |=> o_tick_valid && $stable(
      o_tick
  ));

  a_sym_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_sym_valid && !i_sym_ready |=> o_sym_valid && $stable(
      o_sym
  ));

  a_event_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ev_valid |-> 32'(i_ev.channel) < CHANNELS);

  a_chctl_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_chctl_valid |-> 32'(i_chctl.channel) < CHANNELS);

  a_search_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_done |-> state_r == S_SEARCH);

  a_cn0_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cn0_done |-> state_r == S_CN0);

  a_filter_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_FILT2 |->
                   (fd_next[POWER_W] == fd_next[POWER_W-1]) && !fp_next[POWER_W]);

  a_sync_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_OUT && sync_valid_r |-> need_dump);
`endif

endmodule
