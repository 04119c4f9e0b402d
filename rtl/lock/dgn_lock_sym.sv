// =============================================================================
// dgn_lock_sym.sv : symbol buffer step of the lock unit
// =============================================================================

module dgn_lock_sym
  import dgn_pkg::*;
  import dgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic                  i_source,
    /* verilator lint_off UNUSEDSIGNAL */  // only the symbol fields of both are used
    input lock_cfg_t             i_cfg,
    input event_t                i_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  i_bit_sync,
    input logic                  i_sec_sync,
    input logic                  i_sync_valid,
    input logic      [SEC_W-1:0] i_delta,
    input sym_st_t               i_state,

    output sym_st_t o_state,
    output logic    o_emit,
    output rec_t    o_record
);

  // The first clock sums and counts periods, the second aligns a new sync
  // and closes a full symbol. The parent holds every input but i_state
  // steady through both clocks.

  // ---------------------------------------------------------------------------
  // First clock
  // ---------------------------------------------------------------------------
  sym_st_t                 first;
  logic                    emit;
  logic                    align;
  logic    [      SEC_W:0] index_sum;
  logic    [   SKIP_W-1:0] true_index;
  logic    [SYM_PER_W-1:0] periods_sum;
  sum_t                    source_sum;

  assign index_sum = (SEC_W + 1)'(i_ev.sec_idx[0]) + (SEC_W + 1)'(i_delta);
  assign true_index  = (index_sum >= (SEC_W + 1)'(i_cfg.sec_len)) ?
                       SKIP_W'(index_sum - (SEC_W + 1)'(i_cfg.sec_len)) : SKIP_W'(index_sum);
  assign periods_sum = i_state.periods + SYM_PER_W'(i_ev.periods);
  assign source_sum = i_cfg.pair ? i_ev.sums[TAP_AUX] : i_ev.sums[TAP_P];
  assign align = i_source && (i_state.state == SYM_WAIT) && !i_cfg.pair && i_sync_valid;

  always_comb begin
    first = i_state;
    emit  = 1'b0;
    if (i_source) begin
      case (i_state.state)
        SYM_RUN: begin
          if (!i_ev.partial) begin
            first.i       = i_state.i + source_sum.i;
            first.q       = i_state.q + source_sum.q;
            first.periods = periods_sum;
            emit          = (periods_sum >= SYM_PER_W'(i_cfg.sym_periods));
          end
        end
        SYM_SKIP: begin
          if (!i_ev.partial) begin
            if (SKIP_W'(i_ev.periods) >= i_state.skip) begin
              first.state   = SYM_RUN;
              first.i       = '0;
              first.q       = '0;
              first.periods = '0;
              first.sidx    = i_ev.sidx;
            end else begin
              first.skip = i_state.skip - SKIP_W'(i_ev.periods);
            end
          end
        end
        default: begin
          if (i_cfg.sync_mode == SYNC_NONE || (i_cfg.pair && (i_bit_sync || i_sec_sync))) begin
            first.state   = SYM_RUN;
            first.i       = '0;
            first.q       = '0;
            first.periods = '0;
            first.sidx    = i_ev.sidx;
          end
        end
      endcase
    end
  end

  sym_st_t              first_r;
  logic                 emit_r;
  logic                 align_r;
  logic    [SKIP_W-1:0] true_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r  <= 1'b0;
      align_r <= 1'b0;
    end else if (i_start) begin
      emit_r  <= emit;
      align_r <= align;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      first_r      <= first;
      true_index_r <= true_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Second clock
  // ---------------------------------------------------------------------------
  always_comb begin
    o_state = first_r;
    if (align_r) begin
      o_state.i       = '0;
      o_state.q       = '0;
      o_state.periods = '0;
      o_state.sidx    = i_ev.sidx;
      if (true_index_r == '0) begin
        o_state.state = SYM_RUN;
      end else begin
        o_state.state = SYM_SKIP;
        o_state.skip  = SKIP_W'(i_cfg.sec_len) - true_index_r;
      end
    end
    if (emit_r) begin
      o_state.i       = '0;
      o_state.q       = '0;
      o_state.periods = '0;
      o_state.count   = first_r.count + 1'b1;
      o_state.sidx    = i_ev.sidx;
    end
  end

  always_comb begin
    o_record = '0;
    o_record[0] = {
      first_r.count,
      5'd0,
      i_sec_sync,
      i_bit_sync,
      i_cfg.pair,
      i_ev.session,
      8'(i_ev.channel),
      REC_SYMBOL
    };
    o_record[1] = 64'(first_r.sidx);
    o_record[2] = {first_r.q, first_r.i};
    o_record[3] = 64'(first_r.periods);
  end

  assign o_emit = emit_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> !i_start);

  a_align_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && align |-> !emit);

  a_flags_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !emit_r && !align_r);
`endif

endmodule
