// =============================================================================
// dgn_host_cmdq_formal.sv : proof harness for dgn_host_cmdq
// =============================================================================

// Harness flags start from declared values, because a proof has no reset
// before its first clock.
/* verilator lint_off PROCASSINIT */

module dgn_host_cmdq_formal
  import dgn_pkg::*;
  import dgn_host_pkg::*;
#(
    // Opcode, channel, start flag and the low bytes of the first and last
    // shadow words. Leaving the rest unobserved lets the proof drop them.
    localparam int SLICE_W = 4 + CH_W + 1 + 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_push,
    input  cmd_t                    i_push_cmd,
    input  logic                    i_cmd_ready,
    output logic [CMDQ_COUNT_W-1:0] o_count,
    output logic                    o_cmd_valid,
    output logic [     SLICE_W-1:0] o_cmd_slice
);

  function automatic logic [SLICE_W-1:0] slice(input cmd_t cmd);
    return {cmd.op, cmd.channel, cmd.start_at_block, cmd.shadow[0][7:0], cmd.shadow[31][7:0]};
  endfunction

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // The register file pushes only with room in the queue
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_push) assume (o_count < CMDQ_COUNT_W'(CMDQ_DEPTH));
  end

  cmd_t cmd;

  dgn_host_cmdq u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_cmd (i_push_cmd),
      .o_count    (o_count),
      .o_cmd_valid(o_cmd_valid),
      .i_cmd_ready(i_cmd_ready),
      .o_cmd      (cmd)
  );

  assign o_cmd_slice = slice(cmd);

  dgn_host_cmdq_check #(
      .WIDTH  (SLICE_W),
      .DEPTH  (CMDQ_DEPTH),
      .COUNT_W(CMDQ_COUNT_W)
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_data(slice(i_push_cmd)),
      .o_count    (o_count),
      .o_cmd_valid(o_cmd_valid),
      .i_cmd_ready(i_cmd_ready),
      .o_cmd_data (o_cmd_slice)
  );

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // Where each tracked command sits inside the queue. These are proved with
  // the rest and let k-induction close without searching the RAM states.
  localparam int PTR_W = $clog2(CMDQ_DEPTH);

  typedef logic [PTR_W-1:0] addr_t;

  logic                head_busy;
  logic                a_in_ram;
  logic                b_in_ram;
  addr_t               a_addr;
  addr_t               b_addr;
  addr_t               head_addr;
  logic  [SLICE_W-1:0] a_ram;
  logic  [SLICE_W-1:0] b_ram;
  logic  [SLICE_W-1:0] head_ram;
  logic                helper_en;

  assign head_busy = u_dut.read_pending_r || u_dut.head_valid_r;
  assign a_in_ram  = u_check.a_pos_r >= CMDQ_COUNT_W'(head_busy);
  assign b_in_ram  = u_check.b_pos_r >= CMDQ_COUNT_W'(head_busy);
  assign a_addr    = u_dut.rd_ptr_r[PTR_W-1:0] + addr_t'(u_check.a_pos_r) - addr_t'(head_busy);
  assign b_addr    = u_dut.rd_ptr_r[PTR_W-1:0] + addr_t'(u_check.b_pos_r) - addr_t'(head_busy);
  assign head_addr = u_dut.rd_ptr_r[PTR_W-1:0] - 1'b1;
  assign a_ram     = slice(cmd_t'(u_dut.u_ram.g_array.mem_r[a_addr]));
  assign b_ram     = slice(cmd_t'(u_dut.u_ram.g_array.mem_r[b_addr]));
  assign head_ram  = slice(cmd_t'(u_dut.u_ram.g_array.mem_r[head_addr]));
  assign helper_en = u_check.check_en;

  logic pointer_ok;
  logic one_stage_ok;
  logic a_ram_ok;
  logic b_ram_ok;
  logic a_flight_ok;
  logic b_flight_ok;
  logic order_ok;
  logic positions_ok;

  assign pointer_ok   = u_dut.count_r == CMDQ_COUNT_W'(u_dut.wr_ptr_r - u_dut.rd_ptr_r)
                                       + CMDQ_COUNT_W'(head_busy);
  assign one_stage_ok = !(u_dut.read_pending_r && u_dut.head_valid_r);
  assign a_ram_ok = !(u_check.a_in_r && a_in_ram) || a_ram == u_check.a_data_r;
  assign b_ram_ok = !(u_check.b_in_r && b_in_ram) || b_ram == u_check.b_data_r;
  assign a_flight_ok  = !(u_check.a_in_r && u_check.a_pos_r == '0 && u_dut.read_pending_r)
                        || head_ram == u_check.a_data_r;
  assign b_flight_ok  = !(u_check.b_in_r && u_check.b_pos_r == '0 && u_dut.read_pending_r)
                        || head_ram == u_check.b_data_r;
  assign order_ok = !(u_check.a_in_r && u_check.b_in_r) || u_check.a_pos_r < u_check.b_pos_r;
  assign positions_ok = (!u_check.a_in_r || u_check.a_pos_r < u_check.count_r)
                        && (!u_check.b_in_r || u_check.b_pos_r < u_check.count_r);

  h_pointer_count :
  assert property (@(posedge i_clk) !helper_en || pointer_ok);
  h_head_one_stage :
  assert property (@(posedge i_clk) !helper_en || one_stage_ok);
  h_first_in_ram :
  assert property (@(posedge i_clk) !helper_en || a_ram_ok);
  h_second_in_ram :
  assert property (@(posedge i_clk) !helper_en || b_ram_ok);
  h_first_in_flight :
  assert property (@(posedge i_clk) !helper_en || a_flight_ok);
  h_second_in_flight :
  assert property (@(posedge i_clk) !helper_en || b_flight_ok);
  h_order :
  assert property (@(posedge i_clk) !helper_en || order_ok);
  h_positions :
  assert property (@(posedge i_clk) !helper_en || positions_ok);

endmodule

/* verilator lint_on PROCASSINIT */
