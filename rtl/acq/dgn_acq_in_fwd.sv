// =============================================================================
// dgn_acq_in_fwd.sv : forward pass input streams
// =============================================================================

module dgn_acq_in_fwd
  import dgn_pkg::*;
  import dgn_acq_pkg::*;
  import dgn_fft_pipe_pkg::tw_index_t;
  import dgn_fft_pipe_pkg::twiddle_t;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_kill,
    input fft_size_t       i_size,
    input acq_code_table_t i_codes,

    // Requests
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  fwd_req_t i_req,

    // Beats
    output logic      o_valid,
    input  logic      i_ready,
    output fft_beat_t o_data,
    output logic      o_last,

    // Snapshot reads
    output logic                          o_rd_valid,
    input  logic                          i_rd_ready,
    output logic       [SNAP_WORD_AW-1:0] o_rd_addr,
    input  snap_word_t                    i_rd_data,

    // No signal pass is reading the snapshot, and a block read for the last time
    output logic o_signal_idle,
    output logic o_release,

    // Code memory auxiliary slot
    output logic                  o_cm_req,
    output logic [CODEMEM_AW-1:0] o_cm_addr,
    input  logic                  i_cm_rvalid,
    input  logic [CODEMEM_DW-1:0] i_cm_rdata
);

  localparam int LANES_N = FFT_LANES;
  localparam int DEPTH = 8;
  localparam int COUNT_W = $clog2(DEPTH + 2);
  localparam int BEAT_W = NLOG_MAX - 2;
  localparam int FIFO_W = $bits(fft_beat_t) + 1;
  localparam int PREMIX_ROUND = 1 << (POINT_SCALE_LOG2 - 1);
  localparam int PRODUCT_W = POINT_W + TWIDDLE_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;

  // ---------------------------------------------------------------------------
  // Output queue and credit
  // ---------------------------------------------------------------------------
  // A beat is issued only when the queue has room for it and every beat
  // still in the pipelines.
  logic                    push;
  fft_beat_t               push_data;
  logic                    push_last;
  logic                    pop;
  logic                    q_valid;
  logic      [ FIFO_W-1:0] q_data;
  logic      [COUNT_W-1:0] q_count;
  logic      [COUNT_W-1:0] inflight_r;
  logic      [COUNT_W-1:0] room;
  logic                    flushing_r;
  logic      [        1:0] issued;
  logic                    rep_issue;

  assign room = COUNT_W'(DEPTH) - q_count - inflight_r;

  dgn_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(push && !flushing_r),
      /* verilator lint_off PINCONNECTEMPTY */  // room is tracked by the credit
      .o_wr_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_wr_data ({push_last, push_data}),
      .o_rd_valid(q_valid),
      .i_rd_ready(pop),
      .o_rd_data (q_data),
      .o_count   (q_count)
  );

  assign pop              = q_valid && (i_ready || flushing_r);
  assign o_valid          = q_valid && !flushing_r;
  assign {o_last, o_data} = q_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else if (i_kill) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + COUNT_W'(issued) - COUNT_W'(push);
    end
  end

  // ---------------------------------------------------------------------------
  // Current request
  // ---------------------------------------------------------------------------
  logic                  cur_valid_r;
  fwd_req_t              cur_r;
  logic     [BEAT_W-1:0] beat_r;
  logic     [BEAT_W-1:0] last_beat_r;
  logic                  odd_next_r;
  logic                  sig_even;
  logic                  sig_last;
  logic                  code_start;
  logic                  replica_busy;
  logic                  signal_busy;
  logic                  accept;

  // Registered to keep the job size off the request ready. The size changes
  // only when a job starts, and no signal pass runs in that clock.
  always_ff @(posedge i_clk) begin
    last_beat_r <= BEAT_W'((BLOCK_SAMPLES / LANES_N << i_size) - 1);
  end

  assign sig_even   = cur_valid_r && cur_r.kind == FWD_SIGNAL && !odd_next_r && !replica_busy
                      && i_rd_ready && room >= COUNT_W'(2) && !flushing_r;
  assign sig_last = odd_next_r && beat_r == last_beat_r;
  assign code_start = cur_valid_r && cur_r.kind == FWD_CODE && !replica_busy && !signal_busy
                      && !flushing_r;
  assign o_req_ready = !flushing_r && !i_kill && (!cur_valid_r || sig_last || code_start);
  assign accept = i_req_valid && o_req_ready;
  assign issued = 2'(sig_even || odd_next_r || rep_issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      odd_next_r  <= 1'b0;
      flushing_r  <= 1'b0;
    end else if (i_kill) begin
      cur_valid_r <= 1'b0;
      odd_next_r  <= 1'b0;
      flushing_r  <= 1'b1;
    end else begin
      if (flushing_r && q_count == '0 && !replica_busy) begin
        flushing_r <= 1'b0;
      end
      odd_next_r <= sig_even;
      if (accept) begin
        cur_valid_r <= 1'b1;
      end else if (sig_last || code_start) begin
        cur_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cur_r  <= i_req;
      beat_r <= '0;
    end else if (sig_even || odd_next_r) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Signal beats
  // ---------------------------------------------------------------------------
  // An even beat reads eight points in a read clock and the odd beat follows
  // in the next clock. Twiddles take two clocks, so both beats meet their
  // points and twiddles two clocks after issue.
  logic                    sig_issue;
  logic                    sig_zero;
  logic                    half_beats;
  tw_index_t [LANES_N-1:0] tw_index;
  twiddle_t  [LANES_N-1:0] twiddle;

  assign sig_issue = sig_even || odd_next_r;
  assign half_beats = beat_r[BEAT_W-1:0] >= (last_beat_r >> 1) + 1'b1;
  assign sig_zero = cur_r.half_en && (half_beats != cur_r.half);
  assign o_rd_valid = sig_even;
  assign o_rd_addr  = SNAP_WORD_AW'((SNAP_WORD_AW'(cur_r.slot) << (NLOG_MIN - 3 + int'(i_size)))
                                    + SNAP_WORD_AW'(beat_r >> 1));
  assign o_signal_idle = !(cur_valid_r && cur_r.kind == FWD_SIGNAL);
  // The last read of a block is its last pass, in half-block mode that of
  // the second half
  assign o_release = sig_last && (!cur_r.half_en || cur_r.half) && !cur_r.more && !i_kill;

  always_comb begin
    for (int l = 0; l < LANES_N; l++) begin
      tw_index[l] = tw_index_t'({beat_r, 2'(l)}) << (NLOG_MAX - NLOG_MIN - int'(i_size));
    end
  end

  for (genvar l = 0; l < LANES_N; l++) begin : g_twiddle
    dgn_fft_twiddle_lookup #(
        .STEP_LOG2(0)
    ) u_lookup (
        .i_clk    (i_clk),
        .i_enable (1'b1),
        .i_index  (tw_index[l]),
        .o_twiddle(twiddle[l])
    );
  end

  typedef struct packed {
    logic valid;
    logic odd;
    logic last;
    logic premix;
    logic zero;
  } sig_tag_t;

  sig_tag_t   tag1_r;
  sig_tag_t   tag2_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the lane select is spent by stage 3
  sig_tag_t   tag3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  snap_word_t words_r;
  logic       rd_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag1_r    <= '0;
      tag2_r    <= '0;
      tag3_r    <= '0;
      rd_back_r <= 1'b0;
    end else begin
      tag1_r.valid <= sig_issue && !i_kill;
      tag2_r.valid <= tag1_r.valid && !i_kill;
      tag3_r.valid <= tag2_r.valid && !i_kill;
      rd_back_r <= sig_even;
      tag1_r.odd <= odd_next_r;
      tag1_r.last <= sig_last;
      tag1_r.premix <= cur_r.premix;
      tag1_r.zero <= sig_zero;
      {tag2_r.odd, tag2_r.last, tag2_r.premix, tag2_r.zero} <= {
        tag1_r.odd, tag1_r.last, tag1_r.premix, tag1_r.zero
      };
      {tag3_r.odd, tag3_r.last, tag3_r.premix, tag3_r.zero} <= {
        tag2_r.odd, tag2_r.last, tag2_r.premix, tag2_r.zero
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_back_r) begin
      words_r <= i_rd_data;
    end
  end

  // Premix products
  point_t   [LANES_N-1:0]      x;
  product_t [LANES_N-1:0][3:0] prod;
  product_t [LANES_N-1:0][3:0] prod_r;
  point_t   [LANES_N-1:0]      x_r;

  always_comb begin
    for (int l = 0; l < LANES_N; l++) begin
      x[l] = words_r[(tag2_r.odd?LANES_N : 0)+l];
      prod[l][0] = product_t'(x[l].i) * product_t'(twiddle[l].tc);
      prod[l][1] = product_t'(x[l].q) * product_t'(twiddle[l].ts);
      prod[l][2] = product_t'(x[l].q) * product_t'(twiddle[l].tc);
      prod[l][3] = product_t'(x[l].i) * product_t'(twiddle[l].ts);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag2_r.valid) begin
      prod_r <= prod;
      x_r    <= x;
    end
  end

  // Premix sums, or the plain point scaled by 128, and the half zeroing
  fft_beat_t sig_beat;
  fft_beat_t sig_beat_r;
  logic      sig_push_r;
  logic      sig_last_r;

  always_comb begin
    for (int l = 0; l < LANES_N; l++) begin
      product_t re;
      product_t im;
      re = prod_r[l][0] + prod_r[l][1] + product_t'(PREMIX_ROUND);
      im = prod_r[l][2] - prod_r[l][3] + product_t'(PREMIX_ROUND);
      if (tag3_r.zero) begin
        sig_beat[l] = '0;
      end else if (tag3_r.premix) begin
        sig_beat[l].re = FFT_W'(re >>> POINT_SCALE_LOG2);
        sig_beat[l].im = FFT_W'(im >>> POINT_SCALE_LOG2);
      end else begin
        sig_beat[l].re = FFT_W'(x_r[l].i) <<< POINT_SCALE_LOG2;
        sig_beat[l].im = FFT_W'(x_r[l].q) <<< POINT_SCALE_LOG2;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_push_r <= 1'b0;
    end else begin
      sig_push_r <= tag3_r.valid && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag3_r.valid) begin
      sig_beat_r <= sig_beat;
      sig_last_r <= tag3_r.last;
    end
  end

  assign signal_busy = tag1_r.valid || tag2_r.valid || tag3_r.valid || sig_push_r || odd_next_r;

  // ---------------------------------------------------------------------------
  // Replica beats
  // ---------------------------------------------------------------------------
  acq_code_t code_sel;
  logic      rep_push;
  fft_beat_t rep_beat;
  logic      rep_last;

  assign code_sel = i_codes[cur_r.code];

  dgn_acq_in_replica u_replica (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (code_start),
      .i_kill     (i_kill),
      .i_code     (code_sel),
      .i_size     (i_size),
      .i_issue_ok (room >= COUNT_W'(1) && !flushing_r),
      .o_issue    (rep_issue),
      .o_push     (rep_push),
      .o_beat     (rep_beat),
      .o_last     (rep_last),
      .o_busy     (replica_busy),
      .o_cm_req   (o_cm_req),
      .o_cm_addr  (o_cm_addr),
      .i_cm_rvalid(i_cm_rvalid),
      .i_cm_rdata (i_cm_rdata)
  );

  assign push      = sig_push_r || rep_push;
  assign push_data = sig_push_r ? sig_beat_r : rep_beat;
  assign push_last = sig_push_r ? sig_last_r : rep_last;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sig_push_r && rep_push))
  else $error("dgn_acq_in_fwd: signal and replica beats in one clock");

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sig_issue && rep_issue))
  else $error("dgn_acq_in_fwd: signal and replica issue in one clock");

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(q_count) + 32'(inflight_r) <= DEPTH)
  else $error("dgn_acq_in_fwd: more beats in flight than the queue holds");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_kill |=> o_valid && $stable(
      {o_data, o_last}
  ))
  else $error("dgn_acq_in_fwd: beat changed while waiting");

  a_even_in_read_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sig_even |-> !beat_r[0])
  else $error("dgn_acq_in_fwd: even beat out of step");

  a_size_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(i_size) |-> !sig_issue)
  else $error("dgn_acq_in_fwd: job size changed under a signal pass");
`endif

endmodule
