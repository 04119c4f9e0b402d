// =============================================================================
// tb_evq.sv : self-checking testbench of the lane event queue
// =============================================================================

/* verilator lint_off WIDTHTRUNC */  // random values are cut to field widths on purpose
/* verilator lint_off UNUSEDSIGNAL */  // only the numbering fields of an event are checked

module tb_evq;

  import dgn_pkg::*;

  localparam int EVENTS   = 3000;
  localparam int WATCHDOG = 200_000;

  logic                clk;
  logic                rst_n;
  logic [LANES-1:0]    in_valid;
  logic [LANES-1:0]    in_ready;
  event_t [LANES-1:0]  in_ev;
  logic                out_valid;
  logic                out_ready;
  event_t              out_ev;
  logic                tick_push;
  ch_t                 tick_push_channel;
  int                  ticks_pushed;
  int                  sent[LANES];
  int                  got[LANES];
  int                  cycle;
  int                  seed;
  int                  errors;
  int                  valid_pct;
  int                  ready_pct;

  dgn_evq #(
    .DEPTH (16)
  ) dut (
    .i_clk               (clk),
    .i_rst_n             (rst_n),
    .i_ev_valid          (in_valid),
    .o_ev_ready          (in_ready),
    .i_ev                (in_ev),
    .o_ev_valid          (out_valid),
    .i_ev_ready          (out_ready),
    .o_ev                (out_ev),
    .o_tick_push         (tick_push),
    .o_tick_push_channel (tick_push_channel)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Lanes offer numbered events and hold each until it is taken
  function automatic event_t make(int lane, int n);
    event_t e;
    e          = '0;
    e.channel  = ch_t'(lane);
    e.sidx     = sidx_t'(n);
    e.epoch_cnt = $urandom;
    e.sums[TAP_P].i = $urandom;
    e.kind     = ($urandom % 4 == 0) ? EV_TICK : EV_DUMP;
    return e;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL evq: watchdog");
    if (!rst_n) begin
      in_valid  <= '0;
      out_ready <= 1'b0;
    end else begin
      out_ready <= ($urandom % 100) < 32'(ready_pct);
      // the tick push names exactly the tick latch taken from a lane
      if (tick_push != ((in_valid & in_ready) != '0 && in_ev[tick_push_channel].kind == EV_TICK)
          || (tick_push && !(in_valid[tick_push_channel] && in_ready[tick_push_channel]))) begin
        errors++;
        $display("ERROR: tick push %0d for channel %0d does not match the lane taken", tick_push,
                 tick_push_channel);
      end
      if (tick_push) ticks_pushed <= ticks_pushed + 1;
      for (int l = 0; l < LANES; l++) begin
        if (in_valid[l] && in_ready[l]) begin
          sent[l]     <= sent[l] + 1;
          in_valid[l] <= 1'b0;
        end
        if ((!in_valid[l] || in_ready[l]) && sent[l] + int'(in_valid[l] && in_ready[l]) < EVENTS
            && ($urandom % 100) < 32'(valid_pct)) begin
          in_valid[l] <= 1'b1;
          in_ev[l]    <= make(l, sent[l] + int'(in_valid[l] && in_ready[l]));
        end
      end
      if (out_valid && out_ready) begin
        int l;
        l = int'(out_ev.channel);
        if (l >= LANES || int'(out_ev.sidx) != got[l]) begin
          errors++;
          $display("ERROR: lane %0d event %0d arrived, expected %0d", l, out_ev.sidx, got[l]);
        end else begin
          got[l] <= got[l] + 1;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle     = 0;
    errors    = 0;
    ticks_pushed = 0;
    valid_pct = 60;
    ready_pct = 50;
    for (int l = 0; l < LANES; l++) begin
      sent[l] = 0;
      got[l]  = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20000) @(posedge clk);
    ready_pct = 100;
    valid_pct = 100;
    while (got[0] + got[1] + got[2] + got[3] < LANES * EVENTS) @(posedge clk);
    repeat (5) @(posedge clk);
    if (errors == 0 && !out_valid) begin
      $display("PASS evq seed %0d: %0d events in order, %0d tick pushes, %0d cycles", seed,
               LANES * EVENTS, ticks_pushed, cycle);
      $finish;
    end else begin
      $display("FAIL evq seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
  end

endmodule
