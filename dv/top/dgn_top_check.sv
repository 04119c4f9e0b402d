// =============================================================================
// dgn_top_check.sv : cross-unit and bus checker of dgn_top
// =============================================================================

module dgn_top_check
  import dgn_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int STREAMS  = 4,
    parameter int INDEX_W  = $clog2(CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // lane ring ports
    input logic [LANES-1:0] rd_valid,
    input logic [LANES-1:0] rd_ready,
    input logic [LANES-1:0] rd_last,

    // dispatch and the scheduler's dispatch decision
    input logic                    [LANES-1:0] disp_valid,
    input logic                    [LANES-1:0] disp_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // channel, session, block and rates only
    input dispatch_t               [LANES-1:0] disp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                fire_dispatch,
    input logic      [INDEX_W-1:0]             check_index,

    // channel control, status and streams
    input logic                        chctl_valid,
    input logic                        chctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // opcode and channel only
    input chctl_t                      chctl,
    input ch_status_t [CHANNELS-1:0]   ch_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input stream_t    [CHANNELS-1:0]   ch_stream,
    input logic       [ STREAMS-1:0]   stream_start_pulse,
    input sidx_t      [ STREAMS-1:0]   stream_start_index,
    input logic       [ STREAMS-1:0][1:0] stream_decim,

    // events and loop results
    input logic         [LANES-1:0] lane_ev_valid,
    input logic         [LANES-1:0] lane_ev_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // kind, channel, session, index and number only
    input event_t       [LANES-1:0] lane_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     ev_valid,
    input logic                     ev_ready,
    input logic                     upd_valid,
    input logic                     upd_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // deltas are not followed
    input loop_update_t             upd,
    /* verilator lint_on UNUSEDSIGNAL */

    // time base
    /* verilator lint_off UNUSEDSIGNAL */  // enable and period only
    input tick_cfg_t   tick_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input sidx_t       next_tick_index,
    input logic [15:0] next_tick_num,

    // AXI4-Lite slave
    input logic        i_axil_awvalid,
    input logic        o_axil_awready,
    input logic        i_axil_wvalid,
    input logic        o_axil_wready,
    input logic        o_axil_bvalid,
    input logic        i_axil_bready,
    input logic [ 1:0] o_axil_bresp,
    input logic        i_axil_arvalid,
    input logic        o_axil_arready,
    input logic        o_axil_rvalid,
    input logic        i_axil_rready,
    input logic [31:0] o_axil_rdata,
    input logic [ 1:0] o_axil_rresp,

    // AXI4 master
    input logic        o_axi_awvalid,
    input logic        i_axi_awready,
    input logic [ 3:0] o_axi_awid,
    input logic [39:0] o_axi_awaddr,
    input logic [ 7:0] o_axi_awlen,
    input logic [ 2:0] o_axi_awsize,
    input logic [ 1:0] o_axi_awburst,
    input logic [ 3:0] o_axi_awcache,
    input logic [ 2:0] o_axi_awprot,
    input logic        o_axi_wvalid,
    input logic        i_axi_wready,
    input logic [63:0] o_axi_wdata,
    input logic [ 7:0] o_axi_wstrb,
    input logic        o_axi_wlast,
    input logic        i_axi_bvalid,
    input logic        o_axi_bready
);

  // The event queue holds 16 words and its output register one more
  localparam int EVQ_WORDS = 17;
  localparam int MAX_BURSTS = 8;
  localparam int TICK_SLOTS = 8;
  localparam int OWED_W = 12;
  localparam int EPOCH_W = 16;
  localparam int COUNT_W = 8;

  typedef logic signed [OWED_W-1:0] owed_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ===========================================================================
  // Ring words ahead of the lanes
  // ===========================================================================
  // A lane reads each word in place at the reader's queue head, so the next
  // word of the block must already be queued when the lane takes a word.
  logic [LANES-1:0] word_taken_q;
  logic             ring_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_taken_q <= '0;
    end else begin
      word_taken_q <= rd_valid & rd_ready & ~rd_last;
    end
  end

  assign ring_ok = (word_taken_q & ~rd_valid) == '0;

  // ===========================================================================
  // Dispatch order
  // ===========================================================================
  logic     [LANES-1:0]    disp_fire;
  logic     [CHANNELS-1:0] last_valid_r;
  blk_t     [CHANNELS-1:0] last_block_r;
  session_t [CHANNELS-1:0] last_session_r;
  logic                    order_ok;

  assign disp_fire = disp_valid & disp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (disp_fire[l] && 32'(disp[l].channel) < CHANNELS) begin
          last_valid_r[disp[l].channel[INDEX_W-1:0]]   <= 1'b1;
          last_block_r[disp[l].channel[INDEX_W-1:0]]   <= disp[l].block;
          last_session_r[disp[l].channel[INDEX_W-1:0]] <= disp[l].session;
        end
      end
    end
  end

  always_comb begin
    order_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (disp_fire[l] && 32'(disp[l].channel) < CHANNELS) begin
        if (last_valid_r[disp[l].channel[INDEX_W-1:0]]
            && last_session_r[disp[l].channel[INDEX_W-1:0]] == disp[l].session
            && disp[l].block != last_block_r[disp[l].channel[INDEX_W-1:0]] + 1'b1) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Loop results ahead of the next dispatch
  // ===========================================================================
  // Pilot dumps are counted as the lanes push them, and results as the
  // scheduler takes them. A result reaches the pending slot one clock after
  // it is taken, so it is counted a clock late, as the scheduler counts it.
  logic     upd_fire;
  logic     upd_taken_q;
  ch_t      upd_channel_q;
  session_t upd_session_q;

  assign upd_fire = upd_valid && upd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_taken_q <= 1'b0;
    end else begin
      upd_taken_q <= upd_fire;
    end
    upd_channel_q <= upd.channel;
    upd_session_q <= upd.session;
  end

  // A channel's count is cleared whenever its session changes, and only the
  // channels of this clock's dumps and result are counted, which keeps the
  // per-clock work of the simulation small.
  owed_t    owed_r        [CHANNELS];
  session_t owed_session_r[CHANNELS];
  logic     owed_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        owed_r[c]         <= '0;
        owed_session_r[c] <= ch_status[c].session;
      end
    end else begin
      owed_t owed[CHANNELS];
      for (int c = 0; c < CHANNELS; c++) begin
        owed[c] = (ch_status[c].session != owed_session_r[c]) ? '0 : owed_r[c];
      end
      for (int l = 0; l < LANES; l++) begin
        if (lane_ev_valid[l] && lane_ev_ready[l] && lane_ev[l].kind == EV_DUMP
            && 32'(lane_ev[l].channel) < CHANNELS
            && lane_ev[l].session == ch_status[lane_ev[l].channel[INDEX_W-1:0]].session) begin
          owed[lane_ev[l].channel[INDEX_W-1:0]] = owed[lane_ev[l].channel[INDEX_W-1:0]] + 1'b1;
        end
      end
      if (upd_taken_q && 32'(upd_channel_q) < CHANNELS
          && upd_session_q == ch_status[upd_channel_q[INDEX_W-1:0]].session) begin
        owed[upd_channel_q[INDEX_W-1:0]] = owed[upd_channel_q[INDEX_W-1:0]] - 1'b1;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        owed_r[c]         <= owed[c];
        owed_session_r[c] <= ch_status[c].session;
      end
    end
  end

  assign owed_ok = !fire_dispatch || owed_r[check_index] == '0;

  // The last result with apply set must be in the rates of the next dispatch
  // of its session and generation.
  logic        [CHANNELS-1:0] held_valid_r;
  session_t    [CHANNELS-1:0] held_session_r;
  gen_t        [CHANNELS-1:0] held_gen_r;
  logic        [CHANNELS-1:0][2:0][31:0] held_rates_r;
  logic                       slot_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (disp_fire[l] && 32'(disp[l].channel) < CHANNELS) begin
          held_valid_r[disp[l].channel[INDEX_W-1:0]] <= 1'b0;
        end
      end
      if (upd_fire && upd.apply && 32'(upd.channel) < CHANNELS) begin
        held_valid_r[upd.channel[INDEX_W-1:0]]   <= 1'b1;
        held_session_r[upd.channel[INDEX_W-1:0]] <= upd.session;
        held_gen_r[upd.channel[INDEX_W-1:0]]     <= upd.gen;
        held_rates_r[upd.channel[INDEX_W-1:0]]   <= {upd.carr_rate, upd.code_rate, upd.code_step};
      end
    end
  end

  always_comb begin
    slot_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (disp_fire[l] && 32'(disp[l].channel) < CHANNELS
          && held_valid_r[disp[l].channel[INDEX_W-1:0]]
          && held_session_r[disp[l].channel[INDEX_W-1:0]] == disp[l].session
          && held_gen_r[disp[l].channel[INDEX_W-1:0]] == disp[l].gen
          && held_rates_r[disp[l].channel[INDEX_W-1:0]]
             != {disp[l].ctx.arch.carr_rate, disp[l].ctx.arch.code_rate,
                 disp[l].ctx.arch.code_step}) begin
        slot_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Event queue occupancy
  // ===========================================================================
  logic [5:0] evq_count_r;
  logic       evq_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evq_count_r <= '0;
    end else begin
      evq_count_r <= evq_count_r + 6'($countones(lane_ev_valid & lane_ev_ready))
                   - 6'(ev_valid && ev_ready);
    end
  end

  assign evq_ok = evq_count_r <= 6'(EVQ_WORDS) && (!ev_valid || evq_count_r != '0);

  // ===========================================================================
  // Tick latches
  // ===========================================================================
  // Each arrival of the time base is kept by tick number. A tick latch is
  // checked against it when its channel was started under the current tick
  // settings and its stream has not restarted since. Arrivals step by the
  // period taken at the enable, whatever TICK_PERIOD holds later.
  logic                                  tick_enable_q;
  logic   [          31:0]               tick_period_r;
  logic   [          31:0]               tick_period;
  sidx_t                                 tick_index_q;
  logic   [          15:0]               tick_num_q;
  epoch_t                                tick_epoch_r;
  epoch_t [   STREAMS-1:0]               stream_epoch_r;
  logic   [TICK_SLOTS-1:0]               arrival_valid_r;
  logic   [TICK_SLOTS-1:0][15:0]         arrival_num_r;
  sidx_t  [TICK_SLOTS-1:0]               arrival_index_r;
  logic   [  CHANNELS-1:0]               ch_started_r;
  epoch_t [  CHANNELS-1:0]               ch_tick_epoch_r;
  epoch_t [  CHANNELS-1:0]               ch_stream_epoch_r;
  logic                                  arrival;
  logic                                  chctl_start;

  assign tick_period = tick_enable_q ? tick_period_r : 32'(tick_cfg.period);
  assign arrival = tick_enable_q && tick_cfg.enable && next_tick_num == tick_num_q + 1'b1
                   && next_tick_index == tick_index_q + sidx_t'(tick_period);
  assign chctl_start = chctl_valid && chctl_ready && chctl.op == CMD_START
                       && 32'(chctl.channel) < CHANNELS;

  always_ff @(posedge i_clk) begin
    tick_index_q <= next_tick_index;
    tick_num_q   <= next_tick_num;
    if (!tick_enable_q) tick_period_r <= 32'(tick_cfg.period);
    if (!i_rst_n) begin
      tick_enable_q   <= 1'b0;
      tick_epoch_r    <= '0;
      stream_epoch_r  <= '0;
      arrival_valid_r <= '0;
      ch_started_r    <= '0;
    end else begin
      tick_enable_q <= tick_cfg.enable;
      if (tick_cfg.enable && !tick_enable_q) begin
        tick_epoch_r    <= tick_epoch_r + 1'b1;
        arrival_valid_r <= '0;
      end else if (arrival) begin
        arrival_valid_r[tick_num_q[2:0]] <= 1'b1;
        arrival_num_r[tick_num_q[2:0]]   <= tick_num_q;
        arrival_index_r[tick_num_q[2:0]] <= tick_index_q;
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_start_pulse[s]) stream_epoch_r[s] <= stream_epoch_r[s] + 1'b1;
      end
      if (chctl_start) begin
        ch_started_r[chctl.channel[INDEX_W-1:0]]      <= 1'b1;
        ch_tick_epoch_r[chctl.channel[INDEX_W-1:0]]   <= tick_epoch_r;
        ch_stream_epoch_r[chctl.channel[INDEX_W-1:0]] <=
            stream_epoch_r[ch_stream[chctl.channel[INDEX_W-1:0]]];
      end
    end
  end

  logic tick_ok;

  always_comb begin
    tick_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      logic [INDEX_W-1:0] c;
      logic [2:0]         slot;
      stream_t            s;
      sidx_t              expected;
      c        = lane_ev[l].channel[INDEX_W-1:0];
      slot     = lane_ev[l].tick_num[2:0];
      s        = ch_stream[c];
      expected = (arrival_index_r[slot] - stream_start_index[s]) >> stream_decim[s];
      if (lane_ev_valid[l] && lane_ev_ready[l] && lane_ev[l].kind == EV_TICK
          && 32'(lane_ev[l].channel) < CHANNELS && ch_started_r[c]
          && ch_tick_epoch_r[c] == tick_epoch_r && ch_stream_epoch_r[c] == stream_epoch_r[s]) begin
        if (!arrival_valid_r[slot] || arrival_num_r[slot] != lane_ev[l].tick_num
            || lane_ev[l].sidx != expected) begin
          tick_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // AXI4-Lite slave
  // ===========================================================================
  logic        axil_b_held_q;
  logic [ 1:0] axil_bresp_q;
  logic        axil_r_held_q;
  logic [33:0] axil_r_q;
  count_t      axil_aw_open_r;
  count_t      axil_w_open_r;
  count_t      axil_ar_open_r;
  logic        axil_hold_ok;
  logic        axil_request_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axil_b_held_q  <= 1'b0;
      axil_r_held_q  <= 1'b0;
      axil_aw_open_r <= '0;
      axil_w_open_r  <= '0;
      axil_ar_open_r <= '0;
    end else begin
      axil_b_held_q  <= o_axil_bvalid && !i_axil_bready;
      axil_r_held_q  <= o_axil_rvalid && !i_axil_rready;
      axil_aw_open_r <= axil_aw_open_r + count_t'(i_axil_awvalid && o_axil_awready)
                      - count_t'(o_axil_bvalid && i_axil_bready);
      axil_w_open_r  <= axil_w_open_r + count_t'(i_axil_wvalid && o_axil_wready)
                      - count_t'(o_axil_bvalid && i_axil_bready);
      axil_ar_open_r <= axil_ar_open_r + count_t'(i_axil_arvalid && o_axil_arready)
                      - count_t'(o_axil_rvalid && i_axil_rready);
    end
    axil_bresp_q <= o_axil_bresp;
    axil_r_q     <= {o_axil_rresp, o_axil_rdata};
  end

  assign axil_hold_ok = !(axil_b_held_q && !(o_axil_bvalid && o_axil_bresp == axil_bresp_q))
                        && !(axil_r_held_q && !(o_axil_rvalid
                                                && {o_axil_rresp, o_axil_rdata} == axil_r_q));
  assign axil_request_ok = !(o_axil_bvalid && (axil_aw_open_r == '0 || axil_w_open_r == '0))
                           && !(o_axil_rvalid && axil_ar_open_r == '0);

  // ===========================================================================
  // AXI4 master
  // ===========================================================================
  localparam int AW_W = 4 + 40 + 8 + 3 + 2 + 4 + 3;

  logic            aw_fire;
  logic            w_fire;
  logic            b_fire;
  logic [AW_W-1:0] aw_payload;
  logic            aw_held_q;
  logic [AW_W-1:0] aw_payload_q;
  logic            w_held_q;
  logic [    72:0] w_payload_q;
  logic            axi_hold_ok;
  logic            axi_shape_ok;

  assign aw_fire    = o_axi_awvalid && i_axi_awready;
  assign w_fire     = o_axi_wvalid && i_axi_wready;
  assign b_fire     = i_axi_bvalid && o_axi_bready;
  assign aw_payload = {o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst,
                       o_axi_awcache, o_axi_awprot};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      aw_held_q <= o_axi_awvalid && !i_axi_awready;
      w_held_q  <= o_axi_wvalid && !i_axi_wready;
    end
    aw_payload_q <= aw_payload;
    w_payload_q  <= {o_axi_wdata, o_axi_wstrb, o_axi_wlast};
  end

  assign axi_hold_ok = !(aw_held_q && !(o_axi_awvalid && aw_payload == aw_payload_q))
                       && !(w_held_q && !(o_axi_wvalid
                                          && {o_axi_wdata, o_axi_wstrb, o_axi_wlast} == w_payload_q));

  // Records are eight-beat bursts and write-backs single beats, both INCR
  // on ID 0 and within one 4 KB page
  assign axi_shape_ok = !(o_axi_awvalid && !(o_axi_awid == 4'd0 && o_axi_awsize == 3'd3
                          && o_axi_awburst == 2'd1 && o_axi_awcache == 4'b0011
                          && o_axi_awprot == 3'd0 && (o_axi_awlen == 8'd7 || o_axi_awlen == 8'd0)
                          && 13'(o_axi_awaddr[11:0]) + 13'({o_axi_awlen, 3'd0}) < 13'd4096))
                        && !(o_axi_wvalid && o_axi_wstrb != 8'hFF);

  // Bursts are matched in order. W of a burst may run ahead of its address,
  // so the length of a finished W burst is kept until the address arrives.
  count_t                  aw_count_r;
  count_t                  w_count_r;
  count_t                  b_count_r;
  logic   [ 3:0]           w_beats_r;
  logic   [15:0][7:0]      aw_len_r;
  logic   [15:0][7:0]      w_len_r;
  count_t                  aw_ahead;
  count_t                  w_ahead;
  logic                    wlast_ok;
  logic                    outstanding_ok;
  logic                    response_ok;

  assign aw_ahead = aw_count_r - w_count_r;
  assign w_ahead  = w_count_r - aw_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      b_count_r  <= '0;
      w_beats_r  <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_r[aw_count_r[3:0]] <= o_axi_awlen;
        aw_count_r                <= aw_count_r + 1'b1;
      end
      if (w_fire) begin
        w_beats_r <= o_axi_wlast ? '0 : w_beats_r + 1'b1;
        if (o_axi_wlast) begin
          w_len_r[w_count_r[3:0]] <= 8'(w_beats_r);
          w_count_r               <= w_count_r + 1'b1;
        end
      end
      if (b_fire) b_count_r <= b_count_r + 1'b1;
    end
  end

  // A burst's length is checked at its WLAST when its address is in, and
  // otherwise when the address arrives
  always_comb begin
    wlast_ok = 1'b1;
    if (w_fire && o_axi_wlast) begin
      if (aw_ahead != '0 && !aw_ahead[COUNT_W-1]) begin
        wlast_ok = aw_len_r[w_count_r[3:0]] == 8'(w_beats_r);
      end else if (aw_fire && aw_ahead == '0) begin
        wlast_ok = o_axi_awlen == 8'(w_beats_r);
      end
    end
    if (aw_fire && w_ahead != '0 && !w_ahead[COUNT_W-1]
        && o_axi_awlen != w_len_r[aw_count_r[3:0]]) begin
      wlast_ok = 1'b0;
    end
  end

  assign outstanding_ok = aw_count_r - b_count_r <= count_t'(MAX_BURSTS);
  assign response_ok    = !(b_fire && b_count_r == w_count_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_ring_word_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_ok)
  else $error("dgn_top_check: a lane took a ring word and the next was not queued");

  a_blocks_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok)
  else $error("dgn_top_check: block dispatched out of order, skipped or repeated");

  a_results_before_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_ok)
  else $error("dgn_top_check: channel dispatched before every result of its dumps arrived");

  a_result_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_ok)
  else $error("dgn_top_check: dispatched rates differ from the last applied result");

  a_evq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evq_ok)
  else $error("dgn_top_check: event queue took more than it holds or gave an event not taken");

  a_tick_latch_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick_ok)
  else $error("dgn_top_check: tick latch at a sample other than its tick's");

  a_axil_response_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axil_hold_ok)
  else $error("dgn_top_check: AXI4-Lite response dropped or changed before ready");

  a_axil_response_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axil_request_ok)
  else $error("dgn_top_check: AXI4-Lite response without its request");

  a_axi_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axi_hold_ok)
  else $error("dgn_top_check: AXI4 address or beat dropped or changed before ready");

  a_axi_burst_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axi_shape_ok)
  else $error("dgn_top_check: AXI4 burst of a shape the record writer never issues");

  a_axi_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wlast_ok)
  else $error("dgn_top_check: WLAST not on the last beat of its burst");

  a_axi_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_ok)
  else $error("dgn_top_check: more than eight bursts outstanding");

  a_axi_response_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response_ok)
  else $error("dgn_top_check: write response taken before the last beat of its burst");

endmodule
