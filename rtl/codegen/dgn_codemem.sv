// =============================================================================
// dgn_codemem.sv : code memory with six-slot access round
// =============================================================================

module dgn_codemem
  import dgn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane slots
    input  logic [LANES-1:0]                 i_cm_req,
    input  logic [LANES-1:0][CODEMEM_AW-1:0] i_cm_addr,
    output logic [LANES-1:0]                 o_cm_rvalid,
    output logic [LANES-1:0][CODEMEM_DW-1:0] o_cm_rdata,

    // Auxiliary slot
    input  logic                  i_aux_req,
    input  logic [CODEMEM_AW-1:0] i_aux_addr,
    output logic                  o_aux_rvalid,
    output logic [CODEMEM_DW-1:0] o_aux_rdata,

    // Host slot
    input  logic                  i_host_valid,
    output logic                  o_host_ready,
    input  logic                  i_host_we,
    input  logic [CODEMEM_AW-1:0] i_host_addr,
    input  logic [CODEMEM_DW-1:0] i_host_wdata,
    output logic                  o_host_rvalid,
    output logic [CODEMEM_DW-1:0] o_host_rdata
);

  localparam int SLOTS = 6;
  localparam int SLOT_W = 3;
  localparam int SLOT_AUX = LANES;
  localparam int SLOT_HOST = LANES + 1;
  localparam int DEPTH = 1 << CODEMEM_AW;

  // ---------------------------------------------------------------------------
  // Slot round
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] slot_r;
  logic              run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      run_r  <= 1'b0;
    end else begin
      slot_r <= (slot_r == SLOT_W'(SLOTS - 1)) ? '0 : slot_r + 1'b1;
      run_r  <= 1'b1;
    end
  end

  assign o_host_ready = run_r && slot_r == SLOT_W'(SLOT_HOST);

  // ---------------------------------------------------------------------------
  // Access stage
  // ---------------------------------------------------------------------------
  logic                  take;
  logic                  take_we;
  logic [CODEMEM_AW-1:0] take_addr;

  always_comb begin
    take      = 1'b0;
    take_we   = 1'b0;
    take_addr = i_host_addr;
    if (slot_r < SLOT_W'(LANES)) begin
      take      = i_cm_req[slot_r[LANE_W-1:0]];
      take_addr = i_cm_addr[slot_r[LANE_W-1:0]];
    end else if (slot_r == SLOT_W'(SLOT_AUX)) begin
      take      = i_aux_req;
      take_addr = i_aux_addr;
    end else begin
      take    = i_host_valid && o_host_ready;
      take_we = i_host_we;
    end
  end

  logic                  acc_en_r;
  logic                  acc_we_r;
  logic [CODEMEM_AW-1:0] acc_addr_r;
  logic [CODEMEM_DW-1:0] acc_wdata_r;
  logic [    SLOT_W-1:0] acc_slot_r;
  logic                  out_valid_r;
  logic [    SLOT_W-1:0] out_slot_r;
  logic [CODEMEM_DW-1:0] ram_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_en_r    <= 1'b0;
      acc_we_r    <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      acc_en_r    <= take && run_r;
      acc_we_r    <= take && run_r && take_we;
      out_valid_r <= acc_en_r && !acc_we_r;
    end
  end

  always_ff @(posedge i_clk) begin
    acc_addr_r  <= take_addr;
    acc_wdata_r <= i_host_wdata;
    acc_slot_r  <= slot_r;
    out_slot_r  <= acc_slot_r;
  end

  dgn_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CODEMEM_DW)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (acc_en_r),
      .i_we   (acc_we_r),
      .i_addr (acc_addr_r),
      .i_wdata(acc_wdata_r),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read return, two clocks after the slot
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign o_cm_rvalid[l] = out_valid_r && out_slot_r == SLOT_W'(l);
    assign o_cm_rdata[l]  = ram_rdata;
  end

  assign o_aux_rvalid  = out_valid_r && out_slot_r == SLOT_W'(SLOT_AUX);
  assign o_aux_rdata   = ram_rdata;
  assign o_host_rvalid = out_valid_r && out_slot_r == SLOT_W'(SLOT_HOST);
  assign o_host_rdata  = ram_rdata;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_host_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host_valid && !o_host_ready |=> i_host_valid
      && $stable(
      i_host_we
  ) && $stable(
      i_host_addr
  ) && $stable(
      i_host_wdata
  ))
  else $error("dgn_codemem: host request changed while waiting");

  a_one_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_cm_rvalid, o_aux_rvalid, o_host_rvalid}
  ))
  else $error("dgn_codemem: two read returns in one clock");

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r < SLOT_W'(SLOTS))
  else $error("dgn_codemem: slot counter out of range");
`endif

endmodule
