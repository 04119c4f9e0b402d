// =============================================================================
// dgn_host_irq.sv : interrupt status, enable and output
// =============================================================================

module dgn_host_irq
  import dgn_reg_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [IRQ_BITS-1:0] i_event,
    input  logic [IRQ_BITS-1:0] i_clear,
    input  logic [IRQ_BITS-1:0] i_enable_mask,
    input  logic [IRQ_BITS-1:0] i_enable_data,
    output logic [IRQ_BITS-1:0] o_status,
    output logic [IRQ_BITS-1:0] o_enable,
    output logic                o_irq
);

  logic [IRQ_BITS-1:0] status_r;
  logic [IRQ_BITS-1:0] status_nxt;
  logic [IRQ_BITS-1:0] enable_r;
  logic [IRQ_BITS-1:0] enable_nxt;
  logic                irq_r;

  // Events win over a clear in the same clock
  assign status_nxt = (status_r & ~i_clear) | i_event;
  assign enable_nxt = (enable_r & ~i_enable_mask) | (i_enable_data & i_enable_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      enable_r <= '0;
      irq_r    <= 1'b0;
    end else begin
      status_r <= status_nxt;
      enable_r <= enable_nxt;
      irq_r    <= |(status_nxt & enable_nxt);
    end
  end

  assign o_status = status_r;
  assign o_enable = enable_r;
  assign o_irq    = irq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(o_status & o_enable));
  a_event_sticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_event |=> (o_status & $past(
      i_event
  )) == $past(
      i_event
  ));
`endif

endmodule
