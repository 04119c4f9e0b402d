// =============================================================================
// dgn_fifo_check.sv : order and occupancy checker for dgn_fifo
// =============================================================================

// Checker flags start from declared values, because a proof has no reset
// before its first clock.
/* verilator lint_off PROCASSINIT */

module dgn_fifo_check #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter bit OUT_REG = 1'b0,
    parameter int COUNT_W = $clog2(DEPTH + 2)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_wr_valid,
    input logic               o_wr_ready,
    input logic [  WIDTH-1:0] i_wr_data,
    input logic               o_rd_valid,
    input logic               i_rd_ready,
    input logic [  WIDTH-1:0] o_rd_data,
    input logic [COUNT_W-1:0] o_count
);

  localparam int CAPACITY = DEPTH + (OUT_REG ? 1 : 0);

  // ---------------------------------------------------------------------------
  // Tag choice
  // ---------------------------------------------------------------------------
  // The proof leaves the tagged writes free. A simulation tags writes at
  // random, so every run follows a new pair of words.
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
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_r;
  logic               started_r = 1'b0;
  logic               check_en;

  assign push     = i_wr_valid && o_wr_ready;
  assign pop      = o_rd_valid && i_rd_ready;
  assign check_en = started_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      count_r   <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Two tracked words
  // ---------------------------------------------------------------------------
  // Each tracked word keeps its distance from the head. Word B is tagged only
  // while A is stored, so it always sits behind A.
  logic               a_in_r;
  logic               b_in_r;
  logic [COUNT_W-1:0] a_pos_r;
  logic [COUNT_W-1:0] b_pos_r;
  logic [  WIDTH-1:0] a_data_r;
  logic [  WIDTH-1:0] b_data_r;
  logic [COUNT_W-1:0] behind;
  logic               a_leaves;
  logic               b_leaves;

  assign behind   = count_r - COUNT_W'(pop);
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
      end else if (push && tag_a) begin
        a_in_r   <= 1'b1;
        a_pos_r  <= behind;
        a_data_r <= i_wr_data;
      end

      if (b_in_r) begin
        if (b_leaves) b_in_r <= 1'b0;
        else if (pop) b_pos_r <= b_pos_r - 1'b1;
      end else if (push && tag_b && a_in_r && !a_leaves) begin
        b_in_r   <= 1'b1;
        b_pos_r  <= behind;
        b_data_r <= i_wr_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic             wait_q = 1'b0;
  logic [WIDTH-1:0] data_q;
  logic             stored_q = 1'b0;

  always_ff @(posedge i_clk) begin
    wait_q   <= check_en && o_rd_valid && !i_rd_ready;
    data_q   <= o_rd_data;
    stored_q <= check_en && (behind != '0);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic count_ok;
  logic ready_ok;
  logic valid_ok;
  logic progress_ok;
  logic a_head_ok;
  logic b_head_ok;
  logic stable_ok;

  assign count_ok    = o_count == count_r;
  assign ready_ok    = o_wr_ready == (count_r < COUNT_W'(CAPACITY));
  assign valid_ok    = OUT_REG ? (!o_rd_valid || count_r != '0) : (o_rd_valid == (count_r != '0));
  assign progress_ok = !stored_q || o_rd_valid;
  assign a_head_ok   = !(a_in_r && a_pos_r == '0 && o_rd_valid) || o_rd_data == a_data_r;
  assign b_head_ok   = !(b_in_r && b_pos_r == '0 && o_rd_valid) || o_rd_data == b_data_r;
  assign stable_ok   = !wait_q || (o_rd_valid && o_rd_data == data_q);

  a_count_matches :
  assert property (@(posedge i_clk) !check_en || count_ok);
  a_ready_when_room :
  assert property (@(posedge i_clk) !check_en || ready_ok);
  a_valid_when_stored :
  assert property (@(posedge i_clk) !check_en || valid_ok);
  a_head_progress :
  assert property (@(posedge i_clk) !check_en || progress_ok);
  a_first_word_at_head :
  assert property (@(posedge i_clk) !check_en || a_head_ok);
  a_second_word_at_head :
  assert property (@(posedge i_clk) !check_en || b_head_ok);
  a_head_stable :
  assert property (@(posedge i_clk) !check_en || stable_ok);

  c_full :
  cover property (@(posedge i_clk) check_en && count_r == COUNT_W'(CAPACITY));
  c_second_word_leaves :
  cover property (@(posedge i_clk) check_en && b_leaves);

endmodule

/* verilator lint_on PROCASSINIT */
