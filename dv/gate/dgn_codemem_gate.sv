// =============================================================================
// dgn_codemem_gate.sv : code memory netlist with unknown-output checks
// =============================================================================

// Stands in for dgn_codemem around its netlist
module dgn_codemem
  import dgn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [LANES-1:0]                 i_cm_req,
    input  logic [LANES-1:0][CODEMEM_AW-1:0] i_cm_addr,
    output logic [LANES-1:0]                 o_cm_rvalid,
    output logic [LANES-1:0][CODEMEM_DW-1:0] o_cm_rdata,

    input  logic                  i_aux_req,
    input  logic [CODEMEM_AW-1:0] i_aux_addr,
    output logic                  o_aux_rvalid,
    output logic [CODEMEM_DW-1:0] o_aux_rdata,

    input  logic                  i_host_valid,
    output logic                  o_host_ready,
    input  logic                  i_host_we,
    input  logic [CODEMEM_AW-1:0] i_host_addr,
    input  logic [CODEMEM_DW-1:0] i_host_wdata,
    output logic                  o_host_rvalid,
    output logic [CODEMEM_DW-1:0] o_host_rdata
);

  dgn_codemem_netlist u_netlist (.*);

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
      check(known({o_cm_rvalid, o_aux_rvalid, o_host_ready, o_host_rvalid}),
            "handshake outputs known after reset");
      if (o_host_rvalid) begin
        check(known(o_host_rdata), "host read data known");
      end
    end
  end
`endif

endmodule
