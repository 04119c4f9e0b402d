// =============================================================================
// dgn_sched_formal.sv : proof harness for dgn_sched with modelled neighbours
// =============================================================================

// Harness flags start from declared values, because a proof has no reset
// before its first clock.
/* verilator lint_off PROCASSINIT */

module dgn_sched_formal
  import dgn_pkg::*;
#(
    parameter int CHANNELS = 8,
    parameter int STREAMS  = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_cmd_valid,
    input cmd_t                            i_cmd,
    input logic                            i_chctl_ready,
    input logic         [  LANES-1:0]      i_disp_ready,
    input logic         [  LANES-1:0]      i_wb_valid,
    input writeback_t   [  LANES-1:0]      i_wb,
    input logic                            i_upd_valid,
    input loop_update_t                    i_upd,
    input blk_t         [STREAMS-1:0]      i_wblock,
    input logic         [STREAMS-1:0]      i_stream_running,
    input sidx_t        [STREAMS-1:0]      i_stream_start_index,
    input logic         [STREAMS-1:0][1:0] i_stream_decim,
    input sidx_t                           i_next_tick_index,
    input logic         [       15:0]      i_next_tick_num,
    input logic                            i_tick_enable,
    input logic         [       31:0]      i_tick_period,
    input logic                            i_err_ready,
    input logic                            i_util_clear,
    input logic         [  LANES-1:0]      i_lane_busy,

    output logic o_cmd_ready,
    output logic [LANES-1:0] o_disp_valid,
    output logic [LANES-1:0] o_wb_ready,
    output logic o_upd_ready
);

  localparam int DUMPS_MAX = 2;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  dispatch_t  [LANES-1:0]    disp;
  ch_status_t [CHANNELS-1:0] ch_status;

  /* verilator lint_off PINCONNECTEMPTY */
  dgn_sched #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cmd_valid         (i_cmd_valid),
      .o_cmd_ready         (o_cmd_ready),
      .i_cmd               (i_cmd),
      .o_cmd_refused       (),
      .o_cmd_refused_op    (),
      .o_rb_valid          (),
      .o_rb_channel        (),
      .o_rb_words          (),
      .o_chctl_valid       (),
      .i_chctl_ready       (i_chctl_ready),
      .o_chctl             (),
      .o_disp_valid        (o_disp_valid),
      .i_disp_ready        (i_disp_ready),
      .o_disp              (disp),
      .i_wb_valid          (i_wb_valid),
      .o_wb_ready          (o_wb_ready),
      .i_wb                (i_wb),
      .i_upd_valid         (i_upd_valid),
      .o_upd_ready         (o_upd_ready),
      .i_upd               (i_upd),
      .i_wblock            (i_wblock),
      .o_release           (),
      .o_release_valid     (),
      .i_stream_running    (i_stream_running),
      .i_stream_start_index(i_stream_start_index),
      .i_stream_decim      (i_stream_decim),
      .i_next_tick_index   (i_next_tick_index),
      .i_next_tick_num     (i_next_tick_num),
      .i_tick_enable       (i_tick_enable),
      .i_tick_period       (i_tick_period),
      .o_active            (),
      .o_ch_stream         (),
      .o_err_valid         (),
      .i_err_ready         (i_err_ready),
      .o_err               (),
      .o_ch_status         (ch_status),
      .o_overrun_pulse     (),
      .o_util_busy         (),
      .o_util_elapsed      (),
      .i_util_clear        (i_util_clear),
      .i_lane_busy         (i_lane_busy),
      .o_irq_overrun       (),
      .o_irq_readback      (),
      .o_sync_done_valid   (),
      .o_sync_done_channel ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // ---------------------------------------------------------------------------
  // Lane model
  // ---------------------------------------------------------------------------
  // A lane holds up to two blocks and writes them back in the order taken,
  // with the channel and session of the dispatch.
  logic       [LANES-1:0][1:0] lane_count_r;
  ch_t        [LANES-1:0][1:0] lane_channel_r;
  session_t   [LANES-1:0][1:0] lane_session_r;
  logic       [LANES-1:0]      wb_held_q;
  writeback_t [LANES-1:0]      wb_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_count_r <= '0;
      wb_held_q    <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        logic [1:0] count;
        logic take;
        logic give;
        take  = o_disp_valid[l] && i_disp_ready[l];
        give  = i_wb_valid[l] && o_wb_ready[l];
        count = lane_count_r[l];
        if (give) begin
          lane_channel_r[l][0] <= lane_channel_r[l][1];
          lane_session_r[l][0] <= lane_session_r[l][1];
          count = count - 1'b1;
        end
        if (take) begin
          lane_channel_r[l][count[0]] <= disp[l].channel;
          lane_session_r[l][count[0]] <= disp[l].session;
          count = count + 1'b1;
        end
        lane_count_r[l] <= count;
        wb_held_q[l]    <= i_wb_valid[l] && !o_wb_ready[l];
      end
    end
    wb_q <= i_wb;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (i_disp_ready[l]) assume (lane_count_r[l] < 2'd2);
      if (i_wb_valid[l]) begin
        assume (lane_count_r[l] != '0);
        assume (i_wb[l].channel == lane_channel_r[l][0]);
        assume (i_wb[l].session == lane_session_r[l][0]);
        assume (32'(i_wb[l].pilot_dumps) <= DUMPS_MAX);
      end
      if (wb_held_q[l]) assume (i_wb_valid[l] && i_wb[l] == wb_q[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Loop model
  // ---------------------------------------------------------------------------
  // One result per pilot dump of the current session, after the write-back
  // that reports the dump.
  logic [CHANNELS-1:0][3:0] due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        logic [3:0] due;
        due = due_r[c];
        for (int l = 0; l < LANES; l++) begin
          if (i_wb_valid[l] && o_wb_ready[l] && 32'(i_wb[l].channel) == c
              && i_wb[l].session == ch_status[c].session) begin
            due = due + 4'(i_wb[l].pilot_dumps);
          end
        end
        if (i_upd_valid && o_upd_ready && 32'(i_upd.channel) == c
            && i_upd.session == ch_status[c].session) begin
          due = due - 1'b1;
        end
        due_r[c] <= due;
      end
    end
  end

  // A result of another session can only be late: the loop learns a new
  // session from the START broadcast, before any of its dumps exist.
  session_t upd_current;
  session_t upd_age;

  assign upd_current = ch_status[i_upd.channel[$clog2(CHANNELS)-1:0]].session;
  assign upd_age     = upd_current - i_upd.session;

  always_comb begin
    if (i_upd_valid && 32'(i_upd.channel) < CHANNELS) begin
      if (upd_age == '0)
        assume (due_r[i_upd.channel[$clog2(CHANNELS)-1:0]] != '0);
        else assume (!upd_age[SESSION_W-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Host queue head and ring
  // ---------------------------------------------------------------------------
  logic cmd_held_q = 1'b0;
  cmd_t cmd_q;
  blk_t wblock_q;

  always_ff @(posedge i_clk) begin
    cmd_held_q <= i_rst_n && i_cmd_valid && !o_cmd_ready;
    cmd_q      <= i_cmd;
    wblock_q   <= i_wblock[0];
  end

  always_comb begin
    if (cmd_held_q) assume (i_cmd_valid && i_cmd == cmd_q);
    if (!init_r) assume (i_wblock[0] == wblock_q || i_wblock[0] == wblock_q + 1'b1);
  end

  // ---------------------------------------------------------------------------
  // Fixed payloads
  // ---------------------------------------------------------------------------
  // Scheduling does not depend on the context, rates or most shadow words,
  // so they are held at one legal value to keep the solver on control. The
  // opcode, channel, start flag and start block stay free.
  shadow_t legal_shadow;

  always_comb begin
    legal_shadow                 = '0;
    legal_shadow[SH_CFG1]        = 32'h0101_03FF;
    legal_shadow[SH_SPACING]     = 32'h0200_0200;
    legal_shadow[SH_C0_LFSR_CFG] = 32'h00AA_0204;
    legal_shadow[SH_C0_B_TAPS]   = 32'h0000_03A6;
    legal_shadow[SH_C0_INIT]     = 32'h03FF_03FF;
    legal_shadow[SH_C1_LFSR_CFG] = 32'h00AA_0204;
    legal_shadow[SH_C1_B_TAPS]   = 32'h0000_03A6;
    legal_shadow[SH_C1_INIT]     = 32'h03FF_03FF;
    legal_shadow[SH_C0_SEC]      = 32'h0014_0000;
    legal_shadow[SH_C1_SEC]      = 32'h0014_0000;
    legal_shadow[SH_START_BLOCK] = i_cmd.shadow[SH_START_BLOCK];
  end

  always_comb begin
    assume (i_cmd.shadow == legal_shadow);
    for (int l = 0; l < LANES; l++) assume (i_wb[l].ctx == '0);
    assume (i_upd.carr_rate == '0 && i_upd.code_rate == '0 && i_upd.code_step == '0);
    assume (i_upd.sec_delta == '0 && i_upd.integ_delta == '0);
    assume (i_next_tick_index == '0 && i_next_tick_num == '0 && !i_tick_enable);
    assume (i_tick_period == '0 && i_stream_start_index == '0 && i_stream_decim == '0);
  end

endmodule

/* verilator lint_on PROCASSINIT */
