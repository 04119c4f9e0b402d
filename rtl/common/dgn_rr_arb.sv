// =============================================================================
// dgn_rr_arb.sv : round-robin arbiter, one grant per clock
// =============================================================================

module dgn_rr_arb #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_request,
    input  logic               i_advance,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_grant_index
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_any;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  // The mask holds the requesters after the last one served. The lowest
  // masked request wins, and without one the lowest request overall.
  assign masked       = i_request & mask_r;
  assign grant_masked = masked & (~masked + 1'b1);
  assign grant_any    = i_request & (~i_request + 1'b1);
  assign o_grant      = (masked != '0) ? grant_masked : grant_any;

  always_comb begin
    o_grant_index = '0;
    for (int i = 0; i < N; i++) begin
      o_grant_index |= o_grant[i] ? INDEX_W'(i) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Priority update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_grant != '0) begin
      mask_r <= ~((o_grant << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("dgn_rr_arb: more than one grant");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0)
  else $error("dgn_rr_arb: grant without a request");

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request != '0 |-> o_grant != '0)
  else $error("dgn_rr_arb: requests left without a grant");
`endif

endmodule
