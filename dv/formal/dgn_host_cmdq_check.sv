// =============================================================================
// dgn_host_cmdq_check.sv : order and occupancy checker for the command queue
// =============================================================================

// Checker flags start from declared values, because a proof has no reset
// before its first clock.
/* verilator lint_off PROCASSINIT */

module dgn_host_cmdq_check #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 8,
    parameter int COUNT_W = 4,
    parameter int LATENCY = 3
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_push_data,
    input logic [COUNT_W-1:0] o_count,
    input logic               o_cmd_valid,
    input logic               i_cmd_ready,
    input logic [  WIDTH-1:0] o_cmd_data
);

  // A proof may pass a slice of the command as the data, because every bit
  // takes the same path through the queue.

  // ---------------------------------------------------------------------------
  // Tag choice
  // ---------------------------------------------------------------------------
  logic tag_a;
  logic tag_b;
`ifdef FORMAL
  /* verilator lint_off UNDRIVEN */  // the solver drives the tag choice
  (* anyseq *)logic tag_a_free;
  (* anyseq *)logic tag_b_free;
  /* verilator lint_on UNDRIVEN */
  assign tag_a = tag_a_free;
  assign tag_b = tag_b_free;
`else
  logic [3:0] tag_roll_r;
  always_ff @(posedge i_clk) tag_roll_r <= 4'($urandom);
  assign tag_a = tag_roll_r[1:0] == 2'd0;
  assign tag_b = tag_roll_r[3:2] == 2'd0;
`endif

  // ---------------------------------------------------------------------------
  // Reference occupancy
  // ---------------------------------------------------------------------------
  localparam int GAP_W = $clog2(LATENCY + 2);

  logic               pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] behind;
  logic [  GAP_W-1:0] gap_r;
  logic               started_r = 1'b0;
  logic               check_en;

  assign pop      = o_cmd_valid && i_cmd_ready;
  assign behind   = count_r - COUNT_W'(pop);
  assign check_en = started_r && i_rst_n;

  // head missing while entries wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      count_r   <= '0;
      gap_r     <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
      if (count_r != '0 && !o_cmd_valid) begin
        if (gap_r != '1) gap_r <= gap_r + 1'b1;
      end else begin
        gap_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Two tracked commands
  // ---------------------------------------------------------------------------
  logic               a_in_r;
  logic               b_in_r;
  logic [COUNT_W-1:0] a_pos_r;
  logic [COUNT_W-1:0] b_pos_r;
  logic [  WIDTH-1:0] a_data_r;
  logic [  WIDTH-1:0] b_data_r;
  logic               a_leaves;
  logic               b_leaves;

  assign a_leaves = a_in_r && pop && (a_pos_r == '0);
  assign b_leaves = b_in_r && pop && (b_pos_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_in_r <= 1'b0;
      b_in_r <= 1'b0;
    end else begin
      if (a_in_r) begin
        if (a_leaves) a_in_r <= 1'b0;
        else if (pop) a_pos_r <= a_pos_r - 1'b1;
      end else if (i_push && tag_a && !b_in_r) begin
        a_in_r   <= 1'b1;
        a_pos_r  <= behind;
        a_data_r <= i_push_data;
      end

      if (b_in_r) begin
        if (b_leaves) b_in_r <= 1'b0;
        else if (pop) b_pos_r <= b_pos_r - 1'b1;
      end else if (i_push && tag_b && a_in_r && !a_leaves) begin
        b_in_r   <= 1'b1;
        b_pos_r  <= behind;
        b_data_r <= i_push_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic             wait_q = 1'b0;
  logic [WIDTH-1:0] data_q;

  always_ff @(posedge i_clk) begin
    wait_q <= check_en && o_cmd_valid && !i_cmd_ready;
    data_q <= o_cmd_data;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic count_ok;
  logic room_ok;
  logic valid_ok;
  logic latency_ok;
  logic a_head_ok;
  logic b_head_ok;
  logic stable_ok;

  assign count_ok   = o_count == count_r;
  assign room_ok    = !i_push || count_r < COUNT_W'(DEPTH);
  assign valid_ok   = !o_cmd_valid || count_r != '0;
  assign latency_ok = gap_r < GAP_W'(LATENCY);
  assign a_head_ok  = !(a_in_r && a_pos_r == '0 && o_cmd_valid) || o_cmd_data == a_data_r;
  assign b_head_ok  = !(b_in_r && b_pos_r == '0 && o_cmd_valid) || o_cmd_data == b_data_r;
  assign stable_ok  = !wait_q || (o_cmd_valid && o_cmd_data == data_q);

  a_count_matches :
  assert property (@(posedge i_clk) !check_en || count_ok);
  a_push_with_room :
  assert property (@(posedge i_clk) !check_en || room_ok);
  a_valid_when_stored :
  assert property (@(posedge i_clk) !check_en || valid_ok);
  a_head_within_latency :
  assert property (@(posedge i_clk) !check_en || latency_ok);
  a_first_command_at_head :
  assert property (@(posedge i_clk) !check_en || a_head_ok);
  a_second_command_at_head :
  assert property (@(posedge i_clk) !check_en || b_head_ok);
  a_head_stable :
  assert property (@(posedge i_clk) !check_en || stable_ok);

  c_full :
  cover property (@(posedge i_clk) check_en && count_r == COUNT_W'(DEPTH));
  c_second_command_leaves :
  cover property (@(posedge i_clk) check_en && b_leaves);

endmodule

/* verilator lint_on PROCASSINIT */
