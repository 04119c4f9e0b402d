// =============================================================================
// dgn_lock_cn0.sv : M2M4 C/N0 estimate through logarithm tables
// =============================================================================

module dgn_lock_cn0
  import dgn_pkg::*;
  import dgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_start,
    input logic [   S2_W-1:0] i_s2,
    input logic [   S4_W-1:0] i_s4,
    input logic [        3:0] i_avg,
    input logic [INTEG_W-1:0] i_periods,
    input logic [       15:0] i_code_period_db,

    output logic        o_done,
    output logic [15:0] o_cn0
);

  localparam int STEP_W = 4;
  localparam int WIDE_W = 66;
  localparam int L_W = 25;
  localparam int PROD_W = 45;
  localparam int DB_W = 22;
  localparam logic [STEP_W-1:0] LAST_STEP = 4'd11;

  // Split of the dB gain: 197283 = 3 * 65536 + 675
  localparam logic [9:0] GAIN_LOW = 10'(CN0_DB_GAIN - 3 * 65536);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic              busy_r;
  logic [STEP_W-1:0] step_r;
  logic              done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= busy_r && (step_r == LAST_STEP);
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == LAST_STEP) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  logic        [POWER_W-1:0] m2_r;
  logic        [       62:0] m4_r;
  logic        [INTEG_W-1:0] periods_r;
  logic        [       15:0] db_r;
  logic        [       31:0] part_high_r;
  logic        [       31:0] part_mid_r;
  logic        [       31:0] part_low_r;
  logic        [       63:0] square_r;
  logic signed [ WIDE_W-1:0] z_r;
  logic signed [ WIDE_W-1:0] d_r;
  logic        [  LOG_W-1:0] log_z_r;
  logic        [  LOG_W-1:0] log_d_r;
  logic        [  LOG_W-1:0] log_p_r;
  logic        [  LOG_W-1:0] log_r_r;
  logic        [       47:0] amp_r;
  logic        [       48:0] sum_r;
  logic        [  LOG_W-1:0] log_sum_r;
  logic        [    LOG_W:0] num_r;
  logic        [    LOG_W:0] den_r;
  logic signed [    L_W-1:0] l_r;
  logic signed [ PROD_W-1:0] low_prod_r;
  logic signed [ PROD_W-1:0] high_prod_r;
  logic signed [ PROD_W-1:0] prod_r;
  logic        [       15:0] cn0_r;

  logic signed [   DB_W-1:0] shifted;
  logic signed [   DB_W-1:0] db_value;

  assign shifted  = DB_W'(prod_r >>> 24);
  assign db_value = shifted + $signed({6'd0, db_r});

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      m2_r      <= POWER_W'(i_s2 >> i_avg);
      m4_r      <= 63'(i_s4 >> i_avg);
      periods_r <= i_periods;
      db_r      <= i_code_period_db;
    end else if (busy_r) begin
      case (step_r)
        4'd0: begin
          part_high_r <= m2_r[31:16] * m2_r[31:16];
          part_mid_r  <= m2_r[31:16] * m2_r[15:0];
          part_low_r  <= m2_r[15:0] * m2_r[15:0];
        end
        4'd1: begin
          square_r <= {part_high_r, 32'd0} + {15'd0, part_mid_r, 17'd0} + {32'd0, part_low_r};
        end
        4'd2: begin
          z_r <= $signed({1'b0, square_r, 1'b0}) - $signed({3'd0, m4_r});
          d_r <= $signed({3'd0, m4_r}) - $signed({2'd0, square_r});
        end
        4'd3: begin
          log_z_r <= log2_fix(z_r[63:0]);
          log_d_r <= log2_fix(d_r[63:0]);
          log_p_r <= log2_fix(64'(periods_r));
        end
        4'd4: begin
          log_r_r <= log_z_r >> 1;
          amp_r   <= exp2_fix(log_z_r >> 1);
        end
        4'd5: begin
          sum_r <= 49'(m2_r) + 49'(amp_r);
        end
        4'd6: begin
          log_sum_r <= log2_fix(64'(sum_r));
        end
        4'd7: begin
          num_r <= (LOG_W + 1)'(log_r_r) + (LOG_W + 1)'(log_sum_r);
          den_r <= (LOG_W + 1)'(log_d_r) + (LOG_W + 1)'(log_p_r);
        end
        4'd8: begin
          l_r <= $signed(L_W'(num_r)) - $signed(L_W'(den_r));
        end
        4'd9: begin
          low_prod_r  <= PROD_W'(l_r) * $signed({1'b0, GAIN_LOW});
          high_prod_r <= PROD_W'(l_r) + (PROD_W'(l_r) <<< 1);
        end
        4'd10: begin
          prod_r <= (high_prod_r <<< 16) + low_prod_r;
        end
        4'd11: begin
          if (z_r <= 0) begin
            cn0_r <= 16'd0;
          end else if (d_r <= 0) begin
            cn0_r <= 16'hffff;
          end else if (db_value < 0) begin
            cn0_r <= 16'd0;
          end else if (db_value > DB_W'(65535)) begin
            cn0_r <= 16'hffff;
          end else begin
            cn0_r <= db_value[15:0];
          end
        end
        default: ;
      endcase
    end
  end

  assign o_done = done_r;
  assign o_cn0  = cn0_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_avg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> (i_avg >= 4'd1) && (i_avg <= 4'(AVG_MAX)) && (i_periods != '0));
`endif

endmodule
