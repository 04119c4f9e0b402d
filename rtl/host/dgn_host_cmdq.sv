// =============================================================================
// dgn_host_cmdq.sv : eight-entry channel command queue
// =============================================================================

module dgn_host_cmdq
  import dgn_pkg::*;
  import dgn_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Push from the CMD register
    input  logic                    i_push,
    input  cmd_t                    i_push_cmd,
    output logic [CMDQ_COUNT_W-1:0] o_count,

    // Head to the scheduler
    output logic o_cmd_valid,
    input  logic i_cmd_ready,
    output cmd_t o_cmd
);

  localparam int PTR_W = $clog2(CMDQ_DEPTH);
  localparam int CMD_W = $bits(cmd_t);

  logic [         PTR_W:0] wr_ptr_r;
  logic [         PTR_W:0] rd_ptr_r;
  logic [CMDQ_COUNT_W-1:0] count_r;
  logic                    read_pending_r;
  logic                    head_valid_r;

  logic                    ram_has_entry;
  logic                    read_issue;
  logic                    pop;
  logic [       CMD_W-1:0] ram_rdata;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  dgn_ram_1r1w #(
      .DEPTH(CMDQ_DEPTH),
      .WIDTH(CMD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r[PTR_W-1:0]),
      .i_wr_data(i_push_cmd),
      .i_rd_en  (read_issue),
      .i_rd_addr(rd_ptr_r[PTR_W-1:0]),
      .o_rd_data(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Pointers and head
  // ---------------------------------------------------------------------------
  // An entry becomes readable the clock after its write, so the RAM never
  // sees a read and a write of one address together. The head is the RAM
  // output itself, which holds until the next read, and no read is issued
  // while the head waits.
  assign ram_has_entry = (wr_ptr_r != rd_ptr_r);
  assign read_issue    = ram_has_entry & ~head_valid_r & ~read_pending_r;
  assign pop           = head_valid_r & i_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      count_r        <= '0;
      read_pending_r <= 1'b0;
      head_valid_r   <= 1'b0;
    end else begin
      if (i_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (read_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r        <= count_r + CMDQ_COUNT_W'(i_push) - CMDQ_COUNT_W'(pop);
      read_pending_r <= read_issue;
      if (read_pending_r) head_valid_r <= 1'b1;
      else if (pop) head_valid_r <= 1'b0;
    end
  end

  assign o_count     = count_r;
  assign o_cmd_valid = head_valid_r;
  assign o_cmd       = cmd_t'(ram_rdata);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> count_r < CMDQ_COUNT_W'(CMDQ_DEPTH));
  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CMDQ_COUNT_W'(CMDQ_DEPTH));
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == CMDQ_COUNT_W'(wr_ptr_r - rd_ptr_r)
                              + CMDQ_COUNT_W'(read_pending_r) + CMDQ_COUNT_W'(head_valid_r));
  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ));
  a_head_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> !head_valid_r);
`endif

endmodule
