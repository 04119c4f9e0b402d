// =============================================================================
// dgn_pulse_sync.sv : toggle-based single-pulse clock crossing
// =============================================================================

module dgn_pulse_sync (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    input  logic i_src_pulse,
    output logic o_src_busy,

    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    output logic o_dst_pulse
);

  logic src_pending_r;
  logic src_clear_r;
  logic src_toggle_r;
  logic src_clear_ack;
  logic src_echo;
  logic dst_clear;
  logic dst_toggle;
  logic dst_clear_ack_r;
  logic dst_seen_r;
  logic dst_hold;

  // ---------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------
  // A source reset holds the destination through a four-phase clear
  // handshake. A clear rises only after the acknowledge of the previous one
  // has fallen, and a reset never lowers a clear in progress. The toggle is
  // zeroed only while the destination holds, and the clear falls only when
  // the echo shows the zero, so the toggle and clear bits may cross in
  // either order. A source reset never delivers a pulse, and the two sides
  // restart in step.
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_pending_r <= 1'b1;
    end else if (src_clear_r) begin
      src_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_clear_r <= src_clear_r || !src_clear_ack;
    end else if (src_pending_r && !src_clear_ack) begin
      src_clear_r <= 1'b1;
    end else if (!src_pending_r && src_clear_ack && !src_toggle_r && !src_echo) begin
      src_clear_r <= 1'b0;
    end
  end

  assign o_src_busy = !i_src_rst_n || src_pending_r || src_clear_r || src_clear_ack
                   || (src_toggle_r ^ src_echo);

  always_ff @(posedge i_src_clk) begin
    if (src_clear_r && src_clear_ack) begin
      src_toggle_r <= 1'b0;
    end else if (i_src_pulse && !o_src_busy) begin
      src_toggle_r <= ~src_toggle_r;
    end
  end

  dgn_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_src_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(1'b1),
      .i_data ({dst_clear_ack_r, dst_seen_r}),
      .o_data ({src_clear_ack, src_echo})
  );

  // ---------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------
  dgn_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_dst_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(1'b1),
      .i_data ({src_clear_r, src_toggle_r}),
      .o_data ({dst_clear, dst_toggle})
  );

  // The echo follows the toggle in reset and while held, so a pulse in
  // flight then is dropped rather than delivered later.
  always_ff @(posedge i_dst_clk) begin
    dst_seen_r <= dst_toggle;
  end

  // The clear acknowledge is low in reset, which gives it a known value at
  // power-up and lets a source waiting for it go on.
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_clear_ack_r <= 1'b0;
    end else begin
      dst_clear_ack_r <= dst_clear;
    end
  end

  assign dst_hold    = !i_dst_rst_n || dst_clear || dst_clear_ack_r;
  assign o_dst_pulse = !dst_hold && (dst_toggle ^ dst_seen_r);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_lost_pulse :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) i_src_pulse |-> !o_src_busy)
  else $error("dgn_pulse_sync: pulse while the previous one is in flight");

  a_one_cycle_pulse :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_pulse |=> !o_dst_pulse)
  else $error("dgn_pulse_sync: pulses on consecutive clocks");
`endif

endmodule
