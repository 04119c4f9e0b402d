// =============================================================================
// dgn_async_fifo_check.sv : order, reset and Gray checker for dgn_async_fifo
// =============================================================================

// Checker flags start from declared values, because a proof has no reset
// before its first clock.
/* verilator lint_off PROCASSINIT */

module dgn_async_fifo_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter int PTR_W = $clog2(DEPTH) + 1
) (
    // write port
    input logic             i_wr_clk,
    input logic             i_wr_valid,
    input logic             o_wr_ready,
    input logic [WIDTH-1:0] i_wr_data,

    // read port
    input logic             i_rd_clk,
    input logic             o_rd_valid,
    input logic             i_rd_ready,
    input logic [WIDTH-1:0] o_rd_data,

    // clear handshake and pointers
    input logic             wr_hold,
    input logic             rd_hold,
    input logic             wr_zero,
    input logic             rd_zero,
    input logic             wr_req_r,
    input logic             wr_ack_r,
    input logic             rd_req_s,
    input logic             rd_ack_s,
    input logic             rd_req_r,
    input logic             rd_ack_r,
    input logic             wr_req_s,
    input logic             wr_ack_s,
    input logic [PTR_W-1:0] wr_gray_r,
    input logic [PTR_W-1:0] rd_gray_r
);

  // Words are numbered from zero in each epoch. A side starts a new epoch
  // when it leaves a hold in which it zeroed its pointer. A hold without a
  // zero (an echo seen late) keeps the epoch. The epochs of the two sides
  // stay paired only while each reset or clear starts after the previous
  // handshake has ended, so DGN_ASYNC_FIFO_FREE_RESETS drops the word checks
  // for environments that do not keep resets apart. The pointer checks stay.
  localparam int IDX_W = PTR_W + 1;
  localparam int EPOCH_W = 2;

  typedef logic [IDX_W-1:0] index_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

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
  always_ff @(posedge i_wr_clk) tag_roll_r <= 4'($urandom);
  assign tag_a = tag_roll_r[1:0] == 2'd0;
  assign tag_b = tag_roll_r[3:2] == 2'd0;
`endif

  // ---------------------------------------------------------------------------
  // Write side epoch and index
  // ---------------------------------------------------------------------------
  logic   wr_fire;
  logic   wr_release;
  logic   wr_renew;
  logic   wr_hold_q = 1'b1;
  logic   wr_zeroed_r = 1'b0;
  epoch_t wr_epoch_r = '0;
  index_t wr_index_r = '0;
  epoch_t wr_epoch;
  index_t wr_index;

  assign wr_fire    = i_wr_valid && o_wr_ready;
  assign wr_release = wr_hold_q && !wr_hold;
  assign wr_renew   = wr_release && wr_zeroed_r;
  assign wr_epoch   = wr_epoch_r + epoch_t'(wr_renew);
  assign wr_index   = wr_renew ? '0 : wr_index_r;

  always_ff @(posedge i_wr_clk) begin
    wr_hold_q   <= wr_hold;
    wr_zeroed_r <= (wr_zeroed_r && !wr_release) || wr_zero;
    wr_epoch_r  <= wr_epoch;
    wr_index_r  <= wr_index + index_t'(wr_fire);
  end

  // ---------------------------------------------------------------------------
  // Read side epoch and index
  // ---------------------------------------------------------------------------
  logic   rd_fire;
  logic   rd_release;
  logic   rd_renew;
  logic   rd_hold_q = 1'b1;
  logic   rd_zeroed_r = 1'b0;
  epoch_t rd_epoch_r = '0;
  index_t rd_index_r = '0;
  epoch_t rd_epoch;
  index_t rd_index;

  assign rd_fire    = o_rd_valid && i_rd_ready;
  assign rd_release = rd_hold_q && !rd_hold;
  assign rd_renew   = rd_release && rd_zeroed_r;
  assign rd_epoch   = rd_epoch_r + epoch_t'(rd_renew);
  assign rd_index   = rd_renew ? '0 : rd_index_r;

  // Saturating counts for the empty check, which the index wrap would hide
  index_t wr_sat_r = '0;
  logic   rd_any_r = 1'b0;

  always_ff @(posedge i_wr_clk) begin
    if (wr_renew) wr_sat_r <= index_t'(wr_fire);
    else if (wr_fire && wr_sat_r < index_t'(DEPTH)) wr_sat_r <= wr_sat_r + 1'b1;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_any_r <= (rd_any_r && !rd_renew) || rd_fire;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_hold_q   <= rd_hold;
    rd_zeroed_r <= (rd_zeroed_r && !rd_release) || rd_zero;
    rd_epoch_r  <= rd_epoch;
    rd_index_r  <= rd_index + index_t'(rd_fire);
  end

  // ---------------------------------------------------------------------------
  // Two tracked words
  // ---------------------------------------------------------------------------
  // A word is tagged on the write side and retired on the read side. Each
  // side flips its own flag, so a word is live while the two differ. Word B
  // is tagged only while A is live, so it is written after A.
  logic               a_tag_r = 1'b0;
  logic               a_done_r = 1'b0;
  epoch_t             a_epoch_r;
  index_t             a_index_r;
  logic   [WIDTH-1:0] a_data_r;
  logic               b_tag_r = 1'b0;
  logic               b_done_r = 1'b0;
  epoch_t             b_epoch_r;
  index_t             b_index_r;
  logic   [WIDTH-1:0] b_data_r;
  logic               a_live;
  logic               b_live;
  logic               a_stale;
  logic               b_stale;
  logic               a_read;
  logic               b_read;

  assign a_live  = a_tag_r != a_done_r;
  assign b_live  = b_tag_r != b_done_r;
  assign a_read  = rd_fire && a_live && a_epoch_r == rd_epoch && a_index_r == rd_index;
  assign b_read  = rd_fire && b_live && b_epoch_r == rd_epoch && b_index_r == rd_index;
  // a word of an epoch that the read side has left is dropped
  assign a_stale = a_live && a_epoch_r != rd_epoch && rd_epoch == wr_epoch_r;
  assign b_stale = b_live && b_epoch_r != rd_epoch && rd_epoch == wr_epoch_r;

  always_ff @(posedge i_wr_clk) begin
    if (wr_fire && tag_a && !a_live) begin
      a_tag_r   <= !a_tag_r;
      a_epoch_r <= wr_epoch;
      a_index_r <= wr_index;
      a_data_r  <= i_wr_data;
    end
    if (wr_fire && tag_b && !b_live && a_live && a_epoch_r == wr_epoch) begin
      b_tag_r   <= !b_tag_r;
      b_epoch_r <= wr_epoch;
      b_index_r <= wr_index;
      b_data_r  <= i_wr_data;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (a_read || a_stale) a_done_r <= !a_done_r;
    if (b_read || b_stale) b_done_r <= !b_done_r;
  end

  // ---------------------------------------------------------------------------
  // Held synchronizers
  // ---------------------------------------------------------------------------
  // Registered hold terms only: a reset input may be released before the
  // next edge, so it cannot be relied on to reset a synchronizer.
  logic             rd_sync_held;
  logic             wr_sync_held;
  logic             wr_jump;
  logic             rd_jump;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic             wr_step_q = 1'b0;
  logic             rd_step_q = 1'b0;

  assign rd_sync_held = rd_req_r || rd_ack_r || wr_req_s || wr_ack_s;
  assign wr_sync_held = wr_req_r || wr_ack_r || rd_req_s || rd_ack_s;
  assign wr_jump      = wr_zero && $countones(wr_gray_r) > 1;
  assign rd_jump      = rd_zero && $countones(rd_gray_r) > 1;

  // Pointers hold no meaning until both sides have left the first clear, so
  // the pointer checks start there. The power-up reset is taken to hold both
  // synchronizers in reset for as long as the handshake needs.
  logic wr_started_r = 1'b0;
  logic rd_started_r = 1'b0;
  logic started;

  assign started = wr_started_r && rd_started_r;

  always_ff @(posedge i_wr_clk) begin
    if (wr_renew) wr_started_r <= 1'b1;
  end

  always_ff @(posedge i_rd_clk) begin
    if (rd_renew) rd_started_r <= 1'b1;
  end

  always_ff @(posedge i_wr_clk) begin
    wr_gray_q <= wr_gray_r;
    wr_step_q <= !wr_zero;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_gray_q <= rd_gray_r;
    rd_step_q <= !rd_zero;
  end

  // ---------------------------------------------------------------------------
  // Write side properties
  // ---------------------------------------------------------------------------
  index_t wr_read_count;
  index_t wr_level;
  logic   wr_room_ok;
  logic   wr_empty_ok;
  logic   wr_gray_ok;
  logic   wr_jump_ok;

  assign wr_read_count = (rd_epoch_r == wr_epoch) ? rd_index_r : '0;
  assign wr_level = wr_index - wr_read_count;
  assign wr_room_ok = !wr_fire || wr_level < index_t'(DEPTH);
  assign wr_empty_ok   = wr_hold || (rd_epoch_r == wr_epoch && rd_any_r)
                      || (wr_renew ? 1'b0 : wr_sat_r >= index_t'(DEPTH)) || o_wr_ready;
  assign wr_gray_ok = !started || !wr_step_q || $countones(wr_gray_r ^ wr_gray_q) <= 1;
  assign wr_jump_ok = !started || !wr_jump || rd_sync_held;

`ifndef DGN_ASYNC_FIFO_FREE_RESETS
  a_wr_no_overflow :
  assert property (@(posedge i_wr_clk) wr_room_ok);
  a_wr_empty_after_clear :
  assert property (@(posedge i_wr_clk) wr_empty_ok);
`endif  a_wr_gray_one_bit :
  assert property (@(posedge i_wr_clk) wr_gray_ok);
  a_wr_jump_while_held :
  assert property (@(posedge i_wr_clk) wr_jump_ok);

  // ---------------------------------------------------------------------------
  // Read side properties
  // ---------------------------------------------------------------------------
  logic               rd_wait_q = 1'b0;
  logic   [WIDTH-1:0] rd_data_q;
  index_t             rd_level;
  logic               rd_written_ok;
  logic               a_data_ok;
  logic               b_data_ok;
  logic               rd_stable_ok;
  logic               rd_gray_ok;
  logic               rd_jump_ok;

  always_ff @(posedge i_rd_clk) begin
    rd_wait_q <= o_rd_valid && !i_rd_ready && !rd_hold;
    rd_data_q <= o_rd_data;
  end

  assign rd_level = wr_index_r - rd_index;
  assign rd_written_ok = !rd_fire
                      || (rd_epoch == wr_epoch_r && rd_level != '0 && rd_level <= index_t'(DEPTH));
  assign a_data_ok = !a_read || o_rd_data == a_data_r;
  assign b_data_ok = !b_read || o_rd_data == b_data_r;
  assign rd_stable_ok = !rd_wait_q || rd_hold || (o_rd_valid && o_rd_data == rd_data_q);
  assign rd_gray_ok = !started || !rd_step_q || $countones(rd_gray_r ^ rd_gray_q) <= 1;
  assign rd_jump_ok = !started || !rd_jump || wr_sync_held;

`ifndef DGN_ASYNC_FIFO_FREE_RESETS
  a_rd_only_written :
  assert property (@(posedge i_rd_clk) rd_written_ok);
  a_rd_first_word :
  assert property (@(posedge i_rd_clk) a_data_ok);
  a_rd_second_word :
  assert property (@(posedge i_rd_clk) b_data_ok);
`endif  a_rd_stable :
  assert property (@(posedge i_rd_clk) rd_stable_ok);
  a_rd_gray_one_bit :
  assert property (@(posedge i_rd_clk) rd_gray_ok);
  a_rd_jump_while_held :
  assert property (@(posedge i_rd_clk) rd_jump_ok);

  c_second_word_read :
  cover property (@(posedge i_rd_clk) b_read);
  c_read_after_second_epoch :
  cover property (@(posedge i_rd_clk) rd_fire && rd_epoch == epoch_t'(2));
  c_full :
  cover property (@(posedge i_wr_clk) wr_level == index_t'(DEPTH));

endmodule

/* verilator lint_on PROCASSINIT */
