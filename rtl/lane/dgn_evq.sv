// =============================================================================
// dgn_evq.sv : shared event queue of the four lanes
// =============================================================================

module dgn_evq
  import dgn_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   [LANES-1:0] i_ev_valid,
    output logic   [LANES-1:0] o_ev_ready,
    input  event_t [LANES-1:0] i_ev,

    output logic   o_ev_valid,
    input  logic   i_ev_ready,
    output event_t o_ev,

    output logic o_tick_push,
    output ch_t  o_tick_push_channel
);

  // ---------------------------------------------------------------------------
  // Lane choice
  // ---------------------------------------------------------------------------
  // The lane to take from is chosen a clock ahead and held one-hot in
  // chosen_r, so o_ev_ready and the select of the wide write mux come from
  // registers and never from i_ev_valid. The choice is kept while its lane
  // waits or while no other lane waits, so a lane that raises valid while
  // another is chosen can be taken one clock later at the earliest.
  /* verilator lint_off UNUSEDSIGNAL */  // the one-hot grant alone is used
  logic   [LANE_W-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [ LANES-1:0] grant;
  logic   [ LANES-1:0] chosen_r;
  logic   [ LANES-1:0] chosen_nxt;
  logic   [ LANES-1:0] waiting;
  logic                keep_choice;
  logic                fifo_ready;
  logic                push;
  event_t              lane_ev;

  assign o_ev_ready  = fifo_ready ? chosen_r : '0;
  assign push        = fifo_ready && (i_ev_valid & chosen_r) != '0;

  // Lanes still valid next clock
  assign waiting     = i_ev_valid & ~o_ev_ready;
  assign keep_choice = (waiting & chosen_r) != '0 || waiting == '0;
  assign chosen_nxt  = keep_choice ? chosen_r : grant;

  dgn_rr_arb #(
      .N(LANES)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (waiting),
      .i_advance    (!keep_choice),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chosen_r <= LANES'(1);
    end else begin
      chosen_r <= chosen_nxt;
    end
  end

  // One-hot write mux
  always_comb begin
    lane_ev = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_ev |= chosen_r[l] ? i_ev[l] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // the lock unit needs no occupancy
  logic [$clog2(DEPTH+2)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dgn_fifo #(
      .WIDTH  ($bits(event_t)),
      .DEPTH  (DEPTH),
      .OUT_REG(1'b1)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(push),
      .o_wr_ready(fifo_ready),
      .i_wr_data (lane_ev),
      .o_rd_valid(o_ev_valid),
      .i_rd_ready(i_ev_ready),
      .o_rd_data (o_ev),
      .o_count   (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Tick pushes to the time base
  // ---------------------------------------------------------------------------
  // Formed from the lane valids rather than from push, whose net loads the
  // write enable of every macro.
  logic [LANES-1:0] tick_lanes;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      tick_lanes[l] = i_ev[l].kind == EV_TICK;
    end
    o_tick_push         = fifo_ready && (i_ev_valid & chosen_r & tick_lanes) != '0;
    o_tick_push_channel = lane_ev.channel;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_in_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_valid[l] && !o_ev_ready[l] |=> i_ev_valid[l] && $stable(
        i_ev[l]
    ))
    else $error("dgn_evq: lane event changed while waiting");
  end

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ))
  else $error("dgn_evq: queue head changed while waiting");

  a_choice_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ev_valid & chosen_r) != '0 && !fifo_ready |=> $stable(
      chosen_r
  ))
  else $error("dgn_evq: waiting lane lost its turn");

  a_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting != '0 |=> !fifo_ready || push)
  else $error("dgn_evq: a lane waited with room in the queue");

  a_choice_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(chosen_r))
  else $error("dgn_evq: lane choice not one-hot");

  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ev_ready & i_ev_valid))
  else $error("dgn_evq: two lanes taken in one clock");
`endif

endmodule
