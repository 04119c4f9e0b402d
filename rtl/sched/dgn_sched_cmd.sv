// =============================================================================
// dgn_sched_cmd.sv : channel command engine
// =============================================================================

module dgn_sched_cmd
  import dgn_pkg::*;
  import dgn_sched_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int STREAMS  = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // Queue head
    input  logic i_cmd_valid,
    output logic o_cmd_ready,
    input  cmd_t i_cmd,
    output logic o_wait_valid,
    output ch_t  o_wait_channel,

    // Channel state
    input logic     [CHANNELS-1:0] i_in_flight,
    input logic     [CHANNELS-1:0] i_active,
    input logic     [CHANNELS-1:0] i_configured,
    input logic     [CHANNELS-1:0] i_overrun,
    input logic     [CHANNELS-1:0] i_started,
    input session_t [CHANNELS-1:0] i_session,
    input gen_t     [CHANNELS-1:0] i_gen,
    input stream_t  [CHANNELS-1:0] i_ch_stream,
    input lengths_t [CHANNELS-1:0] i_lengths,

    // Stream write blocks
    input blk_t [STREAMS-1:0] i_wblock,

    // Context RAM port
    output logic o_ctx_req,
    output logic o_ctx_we,
    output ctx_t o_ctx_wdata,
    input  logic i_ctx_gnt,
    input  ctx_t i_ctx_rdata,
    output logic o_hold_dispatch,

    // Configuration RAM port
    output logic    o_cfg_req,
    output ch_cfg_t o_cfg_wdata,
    input  logic    i_cfg_gnt,

    // State changes, one per command
    output logic    o_do_config,
    output logic    o_do_start,
    output logic    o_do_stop,
    output logic    o_do_nco,
    output ch_t     o_do_channel,
    output blk_t    o_start_block,
    output logic    o_start_hold,
    output stream_t o_start_stream,

    // Broadcast, readback and refusal
    output logic                   o_chctl_valid,
    input  logic                   i_chctl_ready,
    output chctl_t                 o_chctl,
    output logic                   o_rb_valid,
    output ch_t                    o_rb_channel,
    output logic      [15:0][31:0] o_rb_words,
    output logic                   o_refused,
    output cmd_op_e                o_refused_op,
    output logic                   o_err_push,
    output err_info_t              o_err_info,
    input  logic                   i_err_free
);

  localparam int INDEX_W = $clog2(CHANNELS);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CHECK,
    ST_WAIT,
    ST_START_BLOCK,
    ST_START_HOLD,
    ST_CTX_WRITE,
    ST_CTX_READ,
    ST_CTX_DATA,
    ST_CFG_WRITE,
    ST_CHCTL,
    ST_REFUSE,
    ST_DONE
  } state_e;

  state_e                state_r;
  state_e                state_nxt;

  // ---------------------------------------------------------------------------
  // Head decode
  // ---------------------------------------------------------------------------
  logic                  in_range;
  logic    [INDEX_W-1:0] index;
  cmd_op_e               op;
  ch_cfg_t               new_cfg;
  stream_t               stream;
  logic                  refuse;
  logic                  start_bad_r;
  logic    [        1:0] rate_memory_r;
  logic    [ CHIP_W-1:0] rate_len_r;
  logic    [       31:0] rate_code_r;
  logic                  rate_bad_r;

  assign in_range = 32'(i_cmd.channel) < CHANNELS;
  assign index    = i_cmd.channel[INDEX_W-1:0];
  assign op       = i_cmd.op;
  assign new_cfg  = cfg_from_shadow(i_cmd.shadow);
  assign stream   = i_ch_stream[index];

  // The START range check is registered to keep the length select off the
  // state decode. The head reaches ST_WAIT only after a clock in ST_IDLE, and
  // the lengths change only at a CONFIGURE, so the register is always current.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_bad_r <= 1'b0;
    end else begin
      start_bad_r <= start_bad(i_cmd.shadow, i_lengths[index]);
    end
  end

  // The code memory bound takes a second stage for its multiply, so a START
  // spends one clock in ST_CHECK before it reaches ST_WAIT.
  always_ff @(posedge i_clk) begin
    rate_memory_r[0] <= i_lengths[index].memory[0];
    rate_memory_r[1] <= i_lengths[index].memory[1] && i_lengths[index].pair;
    rate_len_r       <= i_lengths[index].code_len;
    rate_code_r      <= i_cmd.shadow[SH_CODE_RATE];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_bad_r <= 1'b0;
    end else begin
      rate_bad_r <= rate_bad(rate_memory_r, rate_len_r, rate_code_r);
    end
  end

  always_comb begin
    case (op)
      CMD_CONFIGURE: refuse = i_active[index] || cfg_bad(new_cfg, STREAMS);
      CMD_START:     refuse = !i_configured[index] || i_active[index] || start_bad_r || rate_bad_r;
      CMD_STOP:      refuse = !i_active[index];
      CMD_NCO_WRITE: refuse = !i_active[index];
      CMD_READBACK:  refuse = 1'b0;
      default:       refuse = 1'b1;
    endcase
    if (!in_range) begin
      refuse = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_run && i_cmd_valid) begin
          state_nxt = (op == CMD_START) ? ST_CHECK : ST_WAIT;
        end
      end
      ST_CHECK:       state_nxt = ST_WAIT;
      ST_WAIT: begin
        if (!in_range) begin
          state_nxt = ST_REFUSE;
        end else if (!i_in_flight[index]) begin
          if (refuse) begin
            state_nxt = ST_REFUSE;
          end else begin
            case (op)
              CMD_CONFIGURE: state_nxt = ST_CFG_WRITE;
              CMD_START:     state_nxt = ST_START_BLOCK;
              CMD_STOP:      state_nxt = ST_CHCTL;
              default:       state_nxt = ST_CTX_READ;
            endcase
          end
        end
      end
      ST_START_BLOCK: state_nxt = ST_START_HOLD;
      ST_START_HOLD:  state_nxt = ST_CTX_WRITE;
      ST_CTX_WRITE: begin
        if (i_ctx_gnt) begin
          state_nxt = ST_CHCTL;
        end
      end
      ST_CTX_READ: begin
        if (i_ctx_gnt) begin
          state_nxt = ST_CTX_DATA;
        end
      end
      ST_CTX_DATA: begin
        state_nxt = (op == CMD_READBACK) ? ST_DONE : ST_CHCTL;
      end
      ST_CFG_WRITE: begin
        if (i_cfg_gnt) begin
          state_nxt = ST_CHCTL;
        end
      end
      ST_CHCTL: begin
        if (i_chctl_ready) begin
          state_nxt = ST_DONE;
        end
      end
      ST_REFUSE: begin
        if (i_err_free) begin
          state_nxt = ST_DONE;
        end
      end
      ST_DONE:        state_nxt = ST_IDLE;
      default:        state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_cmd_ready    = (state_r == ST_DONE);
  assign o_wait_valid   = (state_r != ST_IDLE) && in_range;
  assign o_wait_channel = i_cmd.channel;

  // ---------------------------------------------------------------------------
  // START values
  // ---------------------------------------------------------------------------
  // The start block is the block nearest W with the given low 32 bits. The
  // release point is held at it for one clock before the context write.
  blk_t        wblock;
  blk_t        start_block_r;
  logic [31:0] block_offset;

  always_comb begin
    wblock = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (32'(stream) == s) begin
        wblock = i_wblock[s];
      end
    end
  end

  assign block_offset = i_cmd.shadow[SH_START_BLOCK] - wblock[31:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_block_r <= '0;
    end else if (state_r == ST_START_BLOCK) begin
      start_block_r <= i_cmd.start_at_block ?
          wblock + {{(BLK_W - 32) {block_offset[31]}}, block_offset} : wblock;
    end
  end

  assign o_start_block  = start_block_r;
  assign o_start_hold   = (state_r == ST_START_HOLD);
  assign o_start_stream = stream;

  // ---------------------------------------------------------------------------
  // Context writes
  // ---------------------------------------------------------------------------
  ctx_t start_ctx;
  ctx_t nco_ctx;

  always_comb begin
    start_ctx = '0;
    start_ctx.arch.carr_rate = i_cmd.shadow[SH_CARR_RATE];
    start_ctx.arch.carr_phase = i_cmd.shadow[SH_CARR_PHASE];
    start_ctx.arch.code_rate = i_cmd.shadow[SH_CODE_RATE];
    start_ctx.arch.code_frac = i_cmd.shadow[SH_CODE_FRAC];
    start_ctx.arch.chip_idx = i_cmd.shadow[SH_CODE_POS][13:0];
    start_ctx.arch.sec_idx[0] = i_cmd.shadow[SH_CODE_POS][25:16];
    start_ctx.arch.sec_idx[1] = i_cmd.shadow[SH_CODE_POS1][9:0];
    start_ctx.arch.integ_cnt[0] = i_cmd.shadow[SH_CODE_POS1][20:16];
    start_ctx.arch.integ_cnt[1] = i_cmd.shadow[SH_CODE_POS1][28:24];
    start_ctx.arch.next_block = start_block_r;
    start_ctx.arch.next_tick_sidx = '1;
    start_ctx.arch.next_tick_num = '0;
    start_ctx.arch.first_integ = 1'b1;
    start_ctx.arch.fresh = 1'b1;
    start_ctx.arch.start_state[0] = {
      i_cmd.shadow[SH_C0_STATE][13:0], i_cmd.shadow[SH_C0_STATE][29:16]
    };
    start_ctx.arch.start_state[1] = {
      i_cmd.shadow[SH_C1_STATE][13:0], i_cmd.shadow[SH_C1_STATE][29:16]
    };

    nco_ctx = i_ctx_rdata;
    nco_ctx.arch.carr_rate = i_cmd.shadow[SH_CARR_RATE];
    nco_ctx.arch.code_rate = i_cmd.shadow[SH_CODE_RATE];
    nco_ctx.arch.code_step = i_cmd.shadow[SH_CODE_FRAC];
  end

  assign o_ctx_req       = (state_r == ST_CTX_WRITE) || (state_r == ST_CTX_READ) ||
                           (state_r == ST_CTX_DATA && op == CMD_NCO_WRITE);
  assign o_ctx_we = (state_r != ST_CTX_READ);
  assign o_ctx_wdata = (state_r == ST_CTX_WRITE) ? start_ctx : nco_ctx;
  assign o_hold_dispatch = (state_r == ST_CTX_READ);

  assign o_cfg_req = (state_r == ST_CFG_WRITE);
  assign o_cfg_wdata = new_cfg;

  // ---------------------------------------------------------------------------
  // State changes
  // ---------------------------------------------------------------------------
  assign o_do_config = (state_r == ST_CFG_WRITE) && i_cfg_gnt;
  assign o_do_start = (state_r == ST_CTX_WRITE) && i_ctx_gnt;
  assign o_do_stop = (state_r == ST_WAIT) && (state_nxt == ST_CHCTL);
  assign o_do_nco = (state_r == ST_CTX_DATA) && (op == CMD_NCO_WRITE);
  assign o_do_channel = i_cmd.channel;

  // ---------------------------------------------------------------------------
  // Broadcast
  // ---------------------------------------------------------------------------
  // Channel, session and generation are registered on entry to the broadcast,
  // so the channel select stays off the output. START and NCO_WRITE change
  // the session and generation on that same edge, so the values after the
  // command are formed here. The register holds while the broadcast waits.
  ch_t      chctl_channel_r;
  session_t chctl_session_r;
  gen_t     chctl_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chctl_channel_r <= '0;
      chctl_session_r <= '0;
      chctl_gen_r     <= '0;
    end else if (state_r != ST_CHCTL) begin
      chctl_channel_r <= i_cmd.channel;
      chctl_session_r <= i_session[index] + SESSION_W'(op == CMD_START);
      chctl_gen_r     <= i_gen[index] + GEN_W'(op == CMD_START || op == CMD_NCO_WRITE);
    end
  end

  assign o_chctl_valid = (state_r == ST_CHCTL);
  assign o_chctl.op = op;
  assign o_chctl.channel = chctl_channel_r;
  assign o_chctl.session = chctl_session_r;
  assign o_chctl.gen = chctl_gen_r;
  assign o_chctl.shadow = i_cmd.shadow;

  // ---------------------------------------------------------------------------
  // Readback
  // ---------------------------------------------------------------------------
  ch_status_t status;

  assign status.active     = i_active[index];
  assign status.configured = i_configured[index];
  assign status.overrun    = i_overrun[index];
  assign status.session    = i_session[index];
  assign status.gen        = i_gen[index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_valid   <= 1'b0;
      o_rb_channel <= '0;
      o_rb_words   <= '0;
    end else begin
      o_rb_valid <= (state_r == ST_CTX_DATA) && (op == CMD_READBACK);
      if (state_r == ST_CTX_DATA && op == CMD_READBACK) begin
        o_rb_channel <= i_cmd.channel;
        o_rb_words   <= readback_words(i_started[index] ? i_ctx_rdata.arch : '0, status);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Refusal
  // ---------------------------------------------------------------------------
  assign o_refused          = (state_r == ST_REFUSE) && i_err_free;
  assign o_refused_op       = op;
  assign o_err_push         = o_refused;
  assign o_err_info.code    = ERR_CMD_REFUSED;
  assign o_err_info.channel = i_cmd.channel;
  assign o_err_info.session = in_range ? i_session[index] : '0;
  assign o_err_info.op      = op;
  assign o_err_info.block   = '0;
  assign o_err_info.wblock  = '0;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("dgn_sched_cmd: queue head changed before it was taken");

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != ST_IDLE |-> i_cmd_valid)
  else $error("dgn_sched_cmd: queue head dropped during a command");

  a_nco_write_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_CTX_DATA && op == CMD_NCO_WRITE |-> i_ctx_gnt)
  else $error("dgn_sched_cmd: NCO write lost its context RAM slot");

  a_chctl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chctl_valid && !i_chctl_ready |=> o_chctl_valid && $stable(
      o_chctl
  ))
  else $error("dgn_sched_cmd: channel control changed before it was taken");

  a_chctl_after_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chctl_valid |-> o_chctl.channel == i_cmd.channel
      && o_chctl.session == i_session[index] && o_chctl.gen == i_gen[index])
  else $error("dgn_sched_cmd: broadcast does not carry the values after the command");

  a_start_check_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_WAIT |-> start_bad_r == start_bad(
      i_cmd.shadow, i_lengths[index]
  ))
  else $error("dgn_sched_cmd: START range check taken from another head or configuration");

  a_rate_check_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_WAIT && op == CMD_START && in_range |-> rate_bad_r == rate_bad(
      {i_lengths[index].memory[1] && i_lengths[index].pair, i_lengths[index].memory[0]},
      i_lengths[index].code_len,
      i_cmd.shadow[SH_CODE_RATE]
  ))
  else $error("dgn_sched_cmd: code memory bound taken from another head or configuration");

  a_check_for_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_CHECK |-> op == CMD_START)
  else $error("dgn_sched_cmd: a command other than START in the rate check");

  a_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state_r inside {ST_IDLE, ST_CHECK, ST_WAIT}) && in_range |-> !i_in_flight[index])
  else $error("dgn_sched_cmd: command applied to a channel in flight");
`endif

endmodule
