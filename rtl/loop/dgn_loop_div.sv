// =============================================================================
// dgn_loop_div.sv : iterative restoring divider
// =============================================================================

module dgn_loop_div
  import dgn_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_start,
    input logic [DIV_N_W-1:0] i_dividend,
    input logic [DIV_D_W-1:0] i_divisor,
    input logic [        6:0] i_bits,

    output logic               o_busy,
    output logic               o_done,
    output logic [DIV_Q_W-1:0] o_quotient,
    output logic [DIV_D_W-1:0] o_remainder
);

  // The caller names how many quotient bits it needs. When the dividend
  // shifted down by that count is not below the divisor the quotient does
  // not fit, and it saturates to all ones of that width.
  localparam int REM_W = DIV_D_W + 1;

  logic [DIV_N_W-1:0] low_r;
  logic [DIV_N_W-1:0] low_nxt;
  logic [  REM_W-1:0] rem_r;
  logic [  REM_W-1:0] rem_nxt;
  logic [DIV_Q_W-1:0] quot_r;
  logic [DIV_Q_W-1:0] quot_nxt;
  logic [        6:0] count_r;
  logic [        6:0] count_nxt;
  logic               busy_r;
  logic               busy_nxt;
  logic               done_r;
  logic               done_nxt;
  logic [DIV_D_W-1:0] divisor_r;
  logic [DIV_D_W-1:0] divisor_nxt;

  logic [DIV_N_W-1:0] head;
  logic               overflow;
  logic [  REM_W-1:0] trial_in;
  logic [    REM_W:0] trial;
  logic [DIV_Q_W-1:0] ones;

  // ---------------------------------------------------------------------------
  // Start checks
  // ---------------------------------------------------------------------------
  assign head     = (i_bits >= 7'(DIV_N_W)) ? '0 : (i_dividend >> i_bits);
  assign overflow = (head >= DIV_N_W'(i_divisor));
  assign ones     = (i_bits >= 7'(DIV_Q_W)) ? '1 : ((DIV_Q_W'(1) << i_bits) - 1'b1);

  // ---------------------------------------------------------------------------
  // One quotient bit per clock
  // ---------------------------------------------------------------------------
  assign trial_in = {rem_r[REM_W-2:0], low_r[DIV_N_W-1]};
  assign trial    = {1'b0, trial_in} - {2'b00, divisor_r};

  always_comb begin
    low_nxt     = low_r;
    rem_nxt     = rem_r;
    quot_nxt    = quot_r;
    count_nxt   = count_r;
    busy_nxt    = busy_r;
    done_nxt    = 1'b0;
    divisor_nxt = divisor_r;

    if (i_start) begin
      divisor_nxt = i_divisor;
      quot_nxt    = '0;
      rem_nxt     = REM_W'(head);
      low_nxt     = (i_bits == '0) ? '0 : (i_dividend << (7'(DIV_N_W) - i_bits));
      count_nxt   = i_bits;
      if (overflow) begin
        quot_nxt = ones;
        rem_nxt  = '0;
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end else if (i_bits == '0) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end else begin
        busy_nxt = 1'b1;
      end
    end else if (busy_r) begin
      low_nxt   = {low_r[DIV_N_W-2:0], 1'b0};
      count_nxt = count_r - 1'b1;
      if (!trial[REM_W]) begin
        rem_nxt  = trial[REM_W-1:0];
        quot_nxt = {quot_r[DIV_Q_W-2:0], 1'b1};
      end else begin
        rem_nxt  = trial_in;
        quot_nxt = {quot_r[DIV_Q_W-2:0], 1'b0};
      end
      if (count_r == 7'd1) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      busy_r  <= busy_nxt;
      done_r  <= done_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    low_r     <= low_nxt;
    rem_r     <= rem_nxt;
    quot_r    <= quot_nxt;
    divisor_r <= divisor_nxt;
  end

  assign o_busy      = busy_r;
  assign o_done      = done_r;
  assign o_quotient  = quot_r;
  assign o_remainder = rem_r[DIV_D_W-1:0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !i_start)
  else $error("divider started while busy");
  a_rem_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> rem_r < {1'b0, divisor_r})
  else $error("divider remainder out of range");
`endif

endmodule
