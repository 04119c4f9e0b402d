// =============================================================================
// dgn_lane_tap.sv : carrier wipe-off and tap chip selection
// =============================================================================

module dgn_lane_tap
  import dgn_pkg::*;
  import dgn_codegen_pkg::*;
  import dgn_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_valid,
    input lane_samp_t i_samp,

    // Per-set constants
    input logic [SETS-1:0][  SPACING_W-1:0] i_spacing1,
    input logic [SETS-1:0][  SPACING_W-1:0] i_spacing2,
    input logic [SETS-1:0][BOC_RATIO_W-1:0] i_boc_ratio,
    input logic [SETS-1:0]                  i_pair,

    output logic      o_valid,
    output lane_tap_t o_tap
);

  // Offset tap order VE, E, L, VL
  localparam int OFS_VE = 0;
  localparam int OFS_E = 1;
  localparam int OFS_L = 2;
  localparam int OFS_VL = 3;

  // ---------------------------------------------------------------------------
  // Tap offsets, 2^22 per 1/1024 chip
  // ---------------------------------------------------------------------------
  logic [OFFSET_TAPS-1:0][33:0] offset;
  logic [           33:0]       d1;
  logic [           33:0]       d2;

  assign d1 = 34'(i_spacing1[i_samp.set]) << 22;
  assign d2 = 34'(i_spacing2[i_samp.set]) << 22;
  assign offset[OFS_VE] = d2;
  assign offset[OFS_E] = d1;
  assign offset[OFS_L] = -d1;
  assign offset[OFS_VL] = -d2;

  // ---------------------------------------------------------------------------
  // Per-sample work
  // ---------------------------------------------------------------------------
  logic [BEAT_SAMPLES-1:0][            1:0][WIPE_W-1:0] wiped;
  logic [BEAT_SAMPLES-1:0][       TAPS-1:0]             chip;
  logic [BEAT_SAMPLES-1:0][OFFSET_TAPS-1:0]             odd_fix;
  logic [BEAT_SAMPLES-1:0][    KHIGH_W-1:0]             kfrac;
  logic [ BOC_RATIO_W-1:0]                              ratio;

  assign ratio = i_boc_ratio[i_samp.set];

  always_comb begin
    for (int k = 0; k < BEAT_SAMPLES; k++) begin
      logic signed [       2:0] cos_k;
      logic signed [       2:0] sin_k;
      logic signed [WIPE_W-1:0] si;
      logic signed [WIPE_W-1:0] sq;
      logic        [       2:0] prompt_idx;

      // wipe-off of the levels 2y + 1
      cos_k = phase_cos(i_samp.phase[k]);
      sin_k = phase_sin(i_samp.phase[k]);
      si    = WIPE_W'(signed'({i_samp.samples[k].i, 1'b1}));
      sq    = WIPE_W'(signed'({i_samp.samples[k].q, 1'b1}));
      wiped[k][1] = WIPE_W'(si * cos_k + sq * sin_k);
      wiped[k][0] = WIPE_W'(sq * cos_k - si * sin_k);

      // prompt and auxiliary
      prompt_idx = 3'd1 + 3'(i_samp.adv[k]);
      chip[k][TAP_P] = i_samp.win0[prompt_idx];
      if (i_pair[i_samp.set]) begin
        chip[k][TAP_AUX] = i_samp.win1[prompt_idx];
      end else begin
        chip[k][TAP_AUX] = i_samp.win0[prompt_idx] ^ i_samp.noise[i_samp.adv[k]];
      end

      // offset taps
      for (int x = 0; x < OFFSET_TAPS; x++) begin
        /* verilator lint_off UNUSEDSIGNAL */  // only the chip carry of the position is read
        logic [33:0] pos;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [ 2:0] idx;
        pos = 34'(i_samp.frac[k]) + offset[x];
        idx = prompt_idx + {pos[33], pos[33:32]};
        odd_fix[k][x] = ratio[0] && pos[32];
        case (x)
          OFS_VE:  chip[k][TAP_VE] = i_samp.win0[idx];
          OFS_E:   chip[k][TAP_E] = i_samp.win0[idx];
          OFS_L:   chip[k][TAP_L] = i_samp.win0[idx];
          default: chip[k][TAP_VL] = i_samp.win0[idx];
        endcase
      end

      // subcarrier product of the prompt fraction
      begin
        /* verilator lint_off UNUSEDSIGNAL */  // the low bits only carry into the kept ones
        logic [KPROD_W-1:0] product;
        /* verilator lint_on UNUSEDSIGNAL */
        product  = KPROD_W'(KPROD_W'(i_samp.frac[k]) * KPROD_W'(ratio));
        kfrac[k] = product[KPROD_W-1:KOFFSET_LSB];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid;
    end
  end

  // The payload is taken every clock and qualified by the valid bit.
  always_ff @(posedge i_clk) begin
    o_tap.set      <= i_samp.set;
    o_tap.last     <= i_samp.last;
    o_tap.discard  <= i_samp.discard;
    o_tap.wiped    <= wiped;
    o_tap.chip     <= chip;
    o_tap.odd_fix  <= odd_fix;
    o_tap.kfrac    <= kfrac;
    o_tap.pre_mask <= i_samp.pre_mask;
    o_tap.flags    <= i_samp.flags;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (WIPE_MAX < (1 << (WIPE_W - 1)) && BEAT_SAMPLES * WIPE_MAX < (1 << (PART_W - 1)))
    else $fatal(1, "dgn_lane_tap: wipe-off or partial sum width too small");
  end

  a_spacing_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_spacing1[i_samp.set] <= SPACING_W'(1024)
      && i_spacing2[i_samp.set] <= SPACING_W'(1024))
  else $error("dgn_lane_tap: spacing beyond one chip");
`endif

endmodule
