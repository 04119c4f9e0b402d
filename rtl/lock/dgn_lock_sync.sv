// =============================================================================
// dgn_lock_sync.sv : bit sync, sign windows and index corrections
// =============================================================================

module dgn_lock_sync
  import dgn_pkg::*;
  import dgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input step_e                     i_step,
    // Only the sync fields of the state and settings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_channel_t             i_state,
    input lock_cfg_t                 i_cfg,
    input event_t                    i_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      i_one,
    input logic                      i_sign,
    input logic          [SEC_W-1:0] i_closing,
    input logic                      i_lol,

    input logic             i_found,
    input logic [SEC_W-1:0] i_rotation,
    input logic             i_pend,

    output logic                      o_sync_valid,
    output logic          [SEC_W-1:0] o_delta,
    output logic                      o_park,
    output logic                      o_pend,
    output logic                      o_pend_write,
    output lock_channel_t             o_state
);

  // ---------------------------------------------------------------------------
  // Channel fields in hand
  // ---------------------------------------------------------------------------
  lock_channel_t                        st_r;
  logic                                 pend_r;
  logic                                 pend_write_r;
  logic                                 sync_valid_r;
  logic          [SEC_W-1:0]            delta_r;
  logic                                 park_r;
  logic                                 bin_hit_r;
  logic          [BIN_W-1:0]            other_max_r;

  // ---------------------------------------------------------------------------
  // Histogram and sign window helpers
  // ---------------------------------------------------------------------------
  logic          [SEC_W-1:0]            last_index;
  logic          [SEC_W-1:0]            sign_next;
  logic          [ BINS-1:0][BIN_W-1:0] hist_step;
  logic                                 sign_change;
  logic          [BIN_W-1:0]            hit_count;
  logic          [BIN_W-1:0]            other_max;
  logic          [      4:0]            bin_index;
  logic          [  BIN_W:0]            lead_need;

  // a dump belongs to the block of the last sample it closes
  sidx_t                                last_sample;
  blk_t                                 dump_block;

  assign last_sample = i_ev.sidx - 1'b1;
  assign dump_block = BLK_W'(last_sample >> $clog2(BLOCK_SAMPLES));

  assign last_index = SEC_W'(i_cfg.sec_len - 1'b1);
  assign sign_next = (st_r.sign_last == last_index) ? '0 : st_r.sign_last + 1'b1;
  assign sign_change = st_r.have_prev && st_r.prev_one && i_one &&
                      (st_r.prev_i[SCALED_W-1] != i_sign) && (i_closing < SEC_W'(BINS));

  assign bin_index = (i_closing < SEC_W'(BINS)) ? i_closing[4:0] : '0;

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
  assign lead_need = (BIN_W + 1)'(other_max_r) + (BIN_W + 1)'(i_cfg.bs_margin);

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  // The request flags are reset, and the state copy and correction only
  // hold in reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= 1'b0;
      pend_write_r <= 1'b0;
      sync_valid_r <= 1'b0;
      park_r       <= 1'b0;
      bin_hit_r    <= 1'b0;
    end else begin
      case (i_step)
        S_READ: begin
          st_r         <= i_state;
          pend_r       <= i_pend;
          pend_write_r <= 1'b0;
          sync_valid_r <= 1'b0;
          delta_r      <= '0;
          park_r       <= 1'b0;
        end

        // A dump of another generation than the pending correction's was
        // dispatched after the NCO write that lost it, so it carries it again
        S_SCALE: begin
          if (pend_r && i_ev.gen != st_r.pend_gen) begin
            st_r.pend_gen <= i_ev.gen;
            sync_valid_r  <= 1'b1;
            delta_r       <= st_r.pend_delta;
          end
        end

        // histogram and sign window
        S_ADD: begin
          bin_hit_r <= 1'b0;
          if (i_cfg.sync_mode == SYNC_BIT && !st_r.bit_sync && sign_change) begin
            st_r.hist <= hist_step;
            bin_hit_r <= 1'b1;
          end

          if (i_cfg.sync_mode == SYNC_SEC && !st_r.sec_sync) begin
            if (!i_one) begin
              st_r.sign_count <= '0;
            end else begin
              st_r.sign_bits <= {i_sign, st_r.sign_bits[WINDOW-1:1]};
              st_r.sign_last <= i_closing;
              if (st_r.sign_count == '0 || i_closing != sign_next) begin
                st_r.sign_count <= WINDOW_CW'(1);
                st_r.sign_first <= i_closing;
              end else begin
                st_r.sign_count <= st_r.sign_count + 1'b1;
                park_r          <= (st_r.sign_count == WINDOW_CW'(WINDOW - 1));
              end
            end
          end
        end

        S_FILT1: begin
          other_max_r <= other_max;
        end

        // bit sync
        S_FILT2: begin
          if (bin_hit_r && hit_count >= i_cfg.bs_count && (BIN_W + 1)'(hit_count) >= lead_need) begin
            st_r.bit_sync <= 1'b1;
            pend_r <= 1'b1;
            pend_write_r <= 1'b1;
            st_r.pend_gen <= i_ev.gen;
            st_r.pend_delta <= (i_closing == '0) ? '0 : SEC_W'(i_cfg.sec_len - SECLEN_W'(i_closing));
            sync_valid_r <= 1'b1;
            delta_r <= (i_closing == '0) ? '0 : SEC_W'(i_cfg.sec_len - SECLEN_W'(i_closing));
          end
        end

        // Loss of lock: sync is found again from an empty histogram and window.
        // Otherwise a correction carried here marks its block for tick latches.
        S_LOL: begin
          if (i_lol) begin
            st_r.bit_sync   <= 1'b0;
            st_r.sec_sync   <= 1'b0;
            st_r.hist       <= '0;
            st_r.sign_count <= '0;
            pend_r          <= 1'b0;
            pend_write_r    <= 1'b1;
            sync_valid_r    <= 1'b0;
            park_r          <= 1'b0;
          end else if (sync_valid_r) begin
            st_r.fix       <= 1'b1;
            st_r.fix_block <= dump_block;
          end
        end

        // result of the search of a held dump, whose window starts again
        S_RESUME: begin
          st_r.sign_count <= '0;
          if (i_found) begin
            st_r.sec_sync   <= 1'b1;
            pend_r          <= 1'b1;
            pend_write_r    <= 1'b1;
            st_r.pend_gen   <= i_ev.gen;
            st_r.pend_delta <= i_rotation;
            st_r.fix        <= 1'b1;
            st_r.fix_block  <= dump_block;
            sync_valid_r    <= 1'b1;
            delta_r         <= i_rotation;
          end
        end

        default: ;
      endcase
    end
  end

  assign o_sync_valid = sync_valid_r;
  assign o_delta      = delta_r;
  assign o_park       = park_r;
  assign o_pend       = pend_r;
  assign o_pend_write = pend_write_r;
  assign o_state      = st_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_declaration :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_step == S_FILT2 && pend_r |-> !bin_hit_r || st_r.bit_sync);

  a_pend_written_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pend_write_r && pend_r |-> sync_valid_r);

  a_park_secondary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_step == S_LOL && park_r |-> i_cfg.sync_mode == SYNC_SEC);

  a_flags_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !sync_valid_r && !park_r && !bin_hit_r &&
                   !pend_r && !pend_write_r);
`endif

endmodule
