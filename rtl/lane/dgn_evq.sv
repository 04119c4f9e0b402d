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
  // Round-robin lane choice
  // ---------------------------------------------------------------------------
  logic [ LANES-1:0] grant;
  logic [LANE_W-1:0] grant_index;
  logic              fifo_ready;
  logic              push;

  dgn_rr_arb #(
      .N(LANES)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (i_ev_valid),
      .i_advance    (fifo_ready),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  assign push       = fifo_ready && i_ev_valid != '0;
  assign o_ev_ready = fifo_ready ? grant : '0;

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
      .i_wr_data (i_ev[grant_index]),
      .o_rd_valid(o_ev_valid),
      .i_rd_ready(i_ev_ready),
      .o_rd_data (o_ev),
      .o_count   (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Tick pushes to the time base
  // ---------------------------------------------------------------------------
  always_comb begin
    o_tick_push         = push && i_ev[grant_index].kind == EV_TICK;
    o_tick_push_channel = i_ev[grant_index].channel;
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

  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ev_ready & i_ev_valid))
  else $error("dgn_evq: two lanes taken in one clock");
`endif

endmodule
