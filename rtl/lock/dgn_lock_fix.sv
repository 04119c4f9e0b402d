// =============================================================================
// dgn_lock_fix.sv : index correction of a tick latch
// =============================================================================

module dgn_lock_fix
  import dgn_pkg::*;
  import dgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                               i_start,
    input logic      [SEC_W-1:0]              i_delta,
    /* verilator lint_off UNUSEDSIGNAL */  // only the lengths and PAIR are used
    input lock_cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [      1:0][  SEC_W-1:0] i_sec_idx,
    input logic      [      1:0][INTEG_W-1:0] i_integ_cnt,

    output logic                    o_done,
    output logic [1:0][  SEC_W-1:0] o_sec_idx,
    output logic [1:0][INTEG_W-1:0] o_integ_cnt
);

  localparam int STEP_W = $clog2(SEC_W + 1);

  // ---------------------------------------------------------------------------
  // Remainders of the correction, one quotient bit per clock
  // ---------------------------------------------------------------------------
  // The parent holds the settings and indices steady from i_start until
  // o_done, when the corrected indices are valid for one clock. A divisor of
  // zero leaves the correction itself as its remainder.
  logic                busy_r;
  logic                wrap_r;
  logic [  STEP_W-1:0] step_r;
  logic [   SEC_W-1:0] delta_r;
  logic [   SEC_W-1:0] bits_r;
  logic [SECLEN_W-1:0] rem_s1_r;
  logic [   INTEG_W:0] rem_m_r;
  logic [   INTEG_W:0] rem_d_r;

  logic [  SECLEN_W:0] shift_s1;
  logic [ INTEG_W+1:0] shift_m;
  logic [ INTEG_W+1:0] shift_d;

  assign shift_s1 = {rem_s1_r, bits_r[SEC_W-1]};
  assign shift_m  = {rem_m_r, bits_r[SEC_W-1]};
  assign shift_d  = {rem_d_r, bits_r[SEC_W-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      wrap_r <= 1'b0;
      step_r <= '0;
    end else begin
      wrap_r <= 1'b0;
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= STEP_W'(SEC_W);
      end else if (busy_r) begin
        step_r <= step_r - 1'b1;
        if (step_r == STEP_W'(1)) begin
          busy_r <= 1'b0;
          wrap_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      delta_r  <= i_delta;
      bits_r   <= i_delta;
      rem_s1_r <= '0;
      rem_m_r  <= '0;
      rem_d_r  <= '0;
    end else if (busy_r) begin
      bits_r <= bits_r << 1;
      rem_s1_r <= SECLEN_W'((shift_s1 >= (SECLEN_W + 1)'(i_cfg.sec_len1)) ?
                            shift_s1 - (SECLEN_W + 1)'(i_cfg.sec_len1) : shift_s1);
      rem_m_r  <= (INTEG_W + 1)'((shift_m >= (INTEG_W + 2)'(i_cfg.integ)) ?
                                 shift_m - (INTEG_W + 2)'(i_cfg.integ) : shift_m);
      rem_d_r  <= (INTEG_W + 1)'((shift_d >= (INTEG_W + 2)'(i_cfg.data_integ)) ?
                                 shift_d - (INTEG_W + 2)'(i_cfg.data_integ) : shift_d);
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected indices, each below its length
  // ---------------------------------------------------------------------------
  logic [ SECLEN_W:0] sum_s0;
  logic [ SECLEN_W:0] sum_s1;
  logic [INTEG_W+1:0] sum_m;
  logic [INTEG_W+1:0] sum_d;

  assign sum_s0 = (SECLEN_W + 1)'(i_sec_idx[0]) + (SECLEN_W + 1)'(delta_r);
  assign sum_s1 = (SECLEN_W + 1)'(i_sec_idx[1]) + (SECLEN_W + 1)'(rem_s1_r);
  assign sum_m  = (INTEG_W + 2)'(i_integ_cnt[0]) + (INTEG_W + 2)'(rem_m_r);
  assign sum_d  = (INTEG_W + 2)'(i_integ_cnt[1]) + (INTEG_W + 2)'(rem_d_r);

  always_comb begin
    o_sec_idx[0]   = SEC_W'((sum_s0 >= (SECLEN_W + 1)'(i_cfg.sec_len)) ?
                           sum_s0 - (SECLEN_W + 1)'(i_cfg.sec_len) : sum_s0);
    o_integ_cnt[0] = INTEG_W'((sum_m >= (INTEG_W + 2)'(i_cfg.integ)) ?
                             sum_m - (INTEG_W + 2)'(i_cfg.integ) : sum_m);
    o_sec_idx[1] = i_sec_idx[1];
    o_integ_cnt[1] = i_integ_cnt[1];
    if (i_cfg.pair) begin
      o_sec_idx[1]   = SEC_W'((sum_s1 >= (SECLEN_W + 1)'(i_cfg.sec_len1)) ?
                             sum_s1 - (SECLEN_W + 1)'(i_cfg.sec_len1) : sum_s1);
      o_integ_cnt[1] = INTEG_W'((sum_d >= (INTEG_W + 2)'(i_cfg.data_integ)) ?
                               sum_d - (INTEG_W + 2)'(i_cfg.data_integ) : sum_d);
    end
  end

  assign o_done = wrap_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r && !wrap_r);

  a_flags_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !busy_r && !wrap_r);
`endif

endmodule
