// =============================================================================
// dgn_evq_gate.sv : event queue netlist with unknown-output checks
// =============================================================================

// Stands in for dgn_evq around its netlist, which has lost the parameter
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
    output event_t o_ev
);

  localparam int NETLIST_DEPTH = 16;

  initial begin
    if (DEPTH != NETLIST_DEPTH) begin
      $fatal(1, "dgn_evq netlist has depth %0d, the instance asks for %0d", NETLIST_DEPTH, DEPTH);
    end
  end

  dgn_evq_netlist u_netlist (.*);

`ifndef VERILATOR
  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------
  import dgn_tb_pkg::*;

  logic out_of_reset;

  // $isunknown of a concatenation is wrong in Icarus Verilog 13
  function automatic bit known(input logic [4095:0] value);
    return (^value) !== 1'bx;
  endfunction

  initial out_of_reset = 1'b0;

  always @(posedge i_clk) begin
    out_of_reset <= (i_rst_n === 1'b1);
  end

  always @(negedge i_clk) begin
    if (out_of_reset && i_rst_n === 1'b1) begin
      check(known({o_ev_ready, o_ev_valid}), "handshake outputs known after reset");
      if (o_ev_valid) begin
        check(known(o_ev), "valid event known");
      end
    end
  end
`endif

endmodule
