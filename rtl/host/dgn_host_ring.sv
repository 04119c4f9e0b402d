// =============================================================================
// dgn_host_ring.sv : one record ring, indices and write-back
// =============================================================================

module dgn_host_ring
  import dgn_pkg::*;
  import dgn_host_pkg::*;
#(
    parameter bit STALL_WHEN_FULL = 1'b0,
    parameter bit DETECT_MARKER   = 1'b0
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input ring_cfg_t i_cfg,
    input logic      i_start,

    // Records in production order
    input  logic i_rec_valid,
    output logic o_rec_ready,
    input  rec_t i_rec,
    input  logic i_rec_cancel,

    // Burst request to the issue arbiter
    output logic              o_req_valid,
    output logic              o_req_wb,
    output logic              o_req_marker,
    output logic [AXI_AW-1:0] o_req_addr,
    output rec_t              o_req_data,
    input  logic              i_req_grant,

    // Write responses of this ring's bursts, in issue order
    input  logic       i_rsp_valid,
    input  logic       i_rsp_ignore,
    input  logic       i_rsp_wb,
    input  logic       i_rsp_marker,
    input  logic [1:0] i_rsp_resp,
    output logic       o_kill,

    output ring_status_t o_status,
    output ring_event_t  o_event
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                   active_r;
  logic                   hold_valid_r;
  rec_t                   hold_rec_r;
  logic [RING_BASE_W-1:0] hold_addr_r;
  logic                   hold_marker_r;
  logic [           31:0] issue_r;
  logic [           31:0] pi_r;
  logic [           31:0] drops_r;
  logic                   halted_r;
  logic [            1:0] last_error_r;
  logic                   full_r;
  logic                   wb_pending_r;
  logic                   wb_busy_r;
  logic                   wb_failed_r;
  logic [BURST_CNT_W-1:0] outstanding_r;

  logic [           31:0] low_mask;
  logic [           31:0] high_mask;
  logic [           31:0] fill;
  logic [           31:0] fill_start;
  logic                   full_now;
  logic                   full_after;
  logic                   full_start;
  logic                   full_nxt;

  logic                   blocked;
  logic                   drop_cond;
  logic                   take;
  logic                   accept;
  logic                   drop_in;
  logic                   discard;
  logic                   wb_req;
  logic                   rec_req;
  logic                   grant_rec;
  logic                   grant_wb;
  logic                   advance;
  logic                   error;
  logic                   idle;
  logic [RING_SLOT_W-1:0] slot;

  // ---------------------------------------------------------------------------
  // Fill level
  // ---------------------------------------------------------------------------
  // Full is kept one clock ahead from the next issue count, so an accept is
  // never decided on a stale level.
  always_comb begin
    for (int b = 0; b < 32; b++) low_mask[b] = (b < 32'(i_cfg.size_log2));
  end

  assign high_mask  = ~low_mask;
  assign fill       = issue_r - i_cfg.ci;
  assign fill_start = 32'd0 - i_cfg.ci;
  assign full_now   = |(fill & high_mask);
  assign full_after = full_now | (&(fill | high_mask));
  assign full_start = |(fill_start & high_mask);

  always_comb begin
    if (i_start) full_nxt = full_start;
    else if (accept) full_nxt = full_after;
    else full_nxt = full_now;
  end

  // ---------------------------------------------------------------------------
  // Record intake
  // ---------------------------------------------------------------------------
  // A cancelled record is taken at once, even by a full, disabled or halted
  // ring, and is neither written nor counted as a drop.
  assign blocked = ~i_cfg.enable | halted_r;
  assign drop_cond = blocked | (full_r & ~STALL_WHEN_FULL);
  assign o_rec_ready = active_r && !i_start
                     && (drop_cond || i_rec_cancel || (!hold_valid_r && !full_r));
  assign take = i_rec_valid && o_rec_ready;
  assign accept = take && !drop_cond && !i_rec_cancel;
  assign drop_in = take && drop_cond && !i_rec_cancel;
  assign discard = hold_valid_r & (i_start | halted_r);
  assign slot = issue_r[RING_SLOT_W-1:0] & low_mask[RING_SLOT_W-1:0];

  // ---------------------------------------------------------------------------
  // Burst requests, write-back first
  // ---------------------------------------------------------------------------
  // A halt by a record error still lets the write-back owed for the records
  // answered before it go out, so the PI in memory reaches the last good
  // record. Only a write-back error stops write-backs, and wb_busy_r already
  // holds them in the clock of that error. The record request drops in the
  // clock of the error, one clock ahead of halted_r, so no record is issued
  // after its halting response.
  assign wb_req = wb_pending_r & ~wb_busy_r & i_cfg.enable & i_cfg.wb_enable & ~wb_failed_r
                & ~i_start;
  assign rec_req = hold_valid_r & ~halted_r & ~error & ~i_start;
  assign o_req_valid = wb_req | rec_req;
  assign o_req_wb = wb_req;
  assign o_req_marker = ~wb_req & hold_marker_r;
  assign o_req_addr = wb_req ? {i_cfg.wb_addr, 3'd0} : {hold_addr_r, 6'd0};

  always_comb begin
    o_req_data = hold_rec_r;
    if (wb_req) begin
      o_req_data    = '0;
      o_req_data[0] = {32'd0, pi_r};
    end
  end

  assign grant_rec = i_req_grant & ~wb_req;
  assign grant_wb = i_req_grant & wb_req;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  assign advance = i_rsp_valid & ~i_rsp_ignore & ~halted_r & ~i_rsp_wb & ~i_rsp_resp[1];
  assign error = i_rsp_valid & ~i_rsp_ignore & ~halted_r & i_rsp_resp[1];
  assign o_kill = error | i_start;

  // ---------------------------------------------------------------------------
  // Drain state
  // ---------------------------------------------------------------------------
  // The burst count is kept across a restart, because the bursts of the old
  // run stay on the bus until their ignored responses return. A disabled ring
  // requests no write-back, so a write-back still pending does not hold it.
  assign idle = (outstanding_r == '0) && !hold_valid_r && !i_cfg.enable;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      hold_valid_r <= 1'b0;
      issue_r      <= '0;
      pi_r         <= '0;
      drops_r      <= '0;
      halted_r     <= 1'b0;
      last_error_r <= '0;
      full_r       <= 1'b0;
      wb_pending_r <= 1'b0;
      wb_busy_r    <= 1'b0;
      wb_failed_r  <= 1'b0;
      outstanding_r <= '0;
    end else begin
      active_r <= 1'b1;

      if (accept) hold_valid_r <= 1'b1;
      else if (grant_rec || discard) hold_valid_r <= 1'b0;

      if (i_start) issue_r <= '0;
      else if (accept) issue_r <= issue_r + 32'd1;

      if (i_start) pi_r <= '0;
      else if (advance) pi_r <= pi_r + 32'd1;

      drops_r <= drops_r + 32'(drop_in) + 32'(discard);

      if (i_start) halted_r <= 1'b0;
      else if (error) halted_r <= 1'b1;
      if (error) last_error_r <= i_rsp_resp;

      if (i_start) wb_failed_r <= 1'b0;
      else if (error && i_rsp_wb) wb_failed_r <= 1'b1;

      full_r <= full_nxt;

      if (i_start) wb_pending_r <= 1'b0;
      else if (advance && i_cfg.wb_enable) wb_pending_r <= 1'b1;
      else if (grant_wb) wb_pending_r <= 1'b0;

      // The flag waits for the response even when it is ignored, so a ring
      // never has two write-backs on the bus.
      if (grant_wb) wb_busy_r <= 1'b1;
      else if (i_rsp_valid && i_rsp_wb) wb_busy_r <= 1'b0;

      outstanding_r <= outstanding_r + BURST_CNT_W'(i_req_grant) - BURST_CNT_W'(i_rsp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      hold_rec_r    <= i_rec;
      hold_addr_r   <= i_cfg.base + RING_BASE_W'(slot);
      hold_marker_r <= DETECT_MARKER & (i_rec[0][7:0] == REC_MARKER);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_status.pi         = pi_r;
  assign o_status.drops      = drops_r;
  assign o_status.halted     = halted_r;
  assign o_status.full       = full_r;
  assign o_status.last_error = last_error_r;
  assign o_status.idle       = idle;

  assign o_event.advance     = advance;
  assign o_event.drop        = drop_in | discard;
  assign o_event.error       = error;
  assign o_event.marker      = advance & i_rsp_marker;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && !o_rec_ready && active_r && !i_start |=> i_rec_valid);
  a_cancel_not_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_cancel && take |-> !accept && !drop_in);
  a_pi_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> pi_r == $past(
      pi_r
  ) || pi_r == $past(
      pi_r
  ) + 32'd1 || (pi_r == '0 && $past(
      i_start
  )));
  a_pi_behind_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !halted_r |-> issue_r - pi_r <= 32'(MAX_BURSTS + 1));
  // Fill checks hold while the host moves CI only forward and never past PI
  logic [           31:0] mon_ci_r;
  logic [RING_SIZE_W-1:0] mon_size_r;
  logic                   mon_legal_r;
  logic                   mon_legal;

  assign mon_legal = mon_legal_r & (i_cfg.size_log2 == mon_size_r)
                   & (i_cfg.ci - mon_ci_r <= pi_r - mon_ci_r);

  always_ff @(posedge i_clk) begin
    mon_ci_r   <= i_cfg.ci;
    mon_size_r <= i_cfg.size_log2;
    if (!i_rst_n) mon_legal_r <= 1'b0;
    else if (i_start) mon_legal_r <= (i_cfg.ci == '0);
    else mon_legal_r <= mon_legal;
  end

  a_accept_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mon_legal && accept |-> !full_now);
  a_pi_within_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mon_legal && i_cfg.enable && !i_start
                   |-> (pi_r - i_cfg.ci) <= (32'd1 << i_cfg.size_log2));
  a_wb_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_wb |-> !wb_busy_r);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_grant |-> o_req_valid);
  a_no_record_after_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r || error |-> !grant_rec);
  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= BURST_CNT_W'(MAX_BURSTS));
  a_response_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> outstanding_r != '0);
  a_wb_busy_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_busy_r |-> outstanding_r != '0);
  a_idle_no_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle |-> !o_req_valid);
`endif

endmodule
