// =============================================================================
// dgn_loop_cordic.sv : pipelined vectoring CORDIC
// =============================================================================

module dgn_loop_cordic
  import dgn_loop_pkg::*;
#(
    parameter int TAG_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_valid,
    input logic signed [NORM_W-1:0] i_x,
    input logic signed [NORM_W-1:0] i_y,
    input logic                     i_four,
    input logic        [ TAG_W-1:0] i_tag,

    output logic                    o_valid,
    output logic signed [ERR_W-1:0] o_angle,
    output logic        [MAG_W-1:0] o_mag,
    output logic        [TAG_W-1:0] o_tag
);

  typedef logic signed [CORD_W-1:0] cord_t;
  typedef logic signed [ANG_W-1:0] ang_t;

  // ---------------------------------------------------------------------------
  // Pipeline registers, index 0 after the fold
  // ---------------------------------------------------------------------------
  logic  [CORD_IT:0]            valid_r;
  logic  [CORD_IT:0][TAG_W-1:0] tag_r;
  cord_t [CORD_IT:0]            x_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the last y is the residue, never read
  cord_t [CORD_IT:0]            y_r;
  /* verilator lint_on UNUSEDSIGNAL */
  ang_t  [CORD_IT:0]            z_r;
  ang_t  [CORD_IT:0]            z0_r;

  // ---------------------------------------------------------------------------
  // Fold into the right half plane
  // ---------------------------------------------------------------------------
  cord_t                        x_in;
  cord_t                        y_in;

  assign x_in = CORD_W'(i_x);
  assign y_in = CORD_W'(i_y);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    z_r[0]   <= '0;
    if (x_in < 0) begin
      x_r[0]  <= -x_in;
      y_r[0]  <= -y_in;
      z0_r[0] <= i_four ? ANG_HALF : '0;
    end else begin
      x_r[0]  <= x_in;
      y_r[0]  <= y_in;
      z0_r[0] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < CORD_IT; i++) begin : g_iter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[i+1] <= 1'b0;
      end else begin
        valid_r[i+1] <= valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      tag_r[i+1] <= tag_r[i];
      z0_r[i+1]  <= z0_r[i];
      if (y_r[i] >= 0) begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + cordic_angle(i);
      end else begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - cordic_angle(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  logic                    valid_out_r;
  logic        [TAG_W-1:0] tag_out_r;
  logic signed [ERR_W-1:0] angle_r;
  logic        [MAG_W-1:0] mag_r;
  /* verilator lint_off UNUSEDSIGNAL */  // rounding and wrap bits of the angle
  ang_t                    angle_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign angle_full = z0_r[CORD_IT] + z_r[CORD_IT] + ANG_W'(8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_out_r <= 1'b0;
    end else begin
      valid_out_r <= valid_r[CORD_IT];
    end
  end

  always_ff @(posedge i_clk) begin
    tag_out_r <= tag_r[CORD_IT];
    angle_r   <= angle_full[ERR_W+3:4];
    mag_r     <= MAG_W'(x_r[CORD_IT]);
  end

  assign o_valid = valid_out_r;
  assign o_tag   = tag_out_r;
  assign o_angle = angle_r;
  assign o_mag   = mag_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_input_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_x >= -(1 <<< NORM_LIM)) && (i_x < (1 <<< NORM_LIM))
               && (i_y >= -(1 <<< NORM_LIM)) && (i_y < (1 <<< NORM_LIM)))
  else $error("CORDIC input not normalized");
  a_mag_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[CORD_IT] |-> x_r[CORD_IT] >= 0)
  else $error("CORDIC magnitude negative");
`endif

endmodule
