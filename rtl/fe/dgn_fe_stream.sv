// =============================================================================
// dgn_fe_stream.sv : stream mixer, decimator and requantizer
// =============================================================================

module dgn_fe_stream
  import dgn_pkg::*;
#(
    parameter int SAMPLE_BITS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Instants taken by the core
    input logic                    i_valid,
    input sidx_t                   i_index,
    input logic  [SAMPLE_BITS-1:0] i_i,
    input logic  [SAMPLE_BITS-1:0] i_q,
    input logic                    i_blanked,

    // Stream settings
    input stream_cfg_t i_cfg,

    // Stream samples
    output logic o_sample_valid,
    output cplx4_t o_sample,
    output logic o_start_pulse,
    output logic o_stop_pulse,
    output logic o_running,
    output sidx_t o_start_index,
    output logic [31:0] o_blank_count
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int LEVEL_W = SAMPLE_BITS + 1;  // 2x + 1, odd, or 0 when blanked
  localparam int MIX_W = SAMPLE_BITS + 3;  // u*C + u*S, |C| + |S| = 3
  localparam int ACC_W = MIX_W + 3;  // sum of up to 8
  localparam int SHIFT_W = 5;  // SHIFT + 1, 1 to 16
  localparam int START_ALIGN = 3;  // start index is a multiple of 8
  localparam int LEVEL_MAX = (1 << SAMPLE_BITS) - 1;
  localparam int MIX_MAX = 3 * LEVEL_MAX;

  localparam logic signed [ACC_W-1:0] SAT_MAX = ACC_W'((1 << (SAMPLE_BITS - 1)) - 1);
  localparam logic signed [ACC_W-1:0] SAT_MIN = -ACC_W'(1 << (SAMPLE_BITS - 1));

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // ---------------------------------------------------------------------------
  // Start, stop and mixer
  // ---------------------------------------------------------------------------
  logic                 running_r;
  logic                 mix_en_r;
  logic   [        1:0] decim_r;
  logic   [SHIFT_W-1:0] shift_r;
  logic   [       31:0] phase_r;

  logic                 start_now;
  logic                 stop_now;
  logic                 take;
  logic                 mix_en;
  logic   [       31:0] phase;
  logic   [        2:0] phase_k;
  level_t               level_i;
  level_t               level_q;
  mix_t                 raw_i;
  mix_t                 raw_q;
  mix_t                 table_cos;
  mix_t                 table_sin;
  mix_t                 mixed_i;
  mix_t                 mixed_q;

  assign start_now = i_valid && i_cfg.enable && !running_r && (i_index[START_ALIGN-1:0] == '0);
  assign stop_now  = running_r && !i_cfg.enable;
  assign take      = i_valid && ((running_r && i_cfg.enable) || start_now);
  assign mix_en    = start_now ? i_cfg.mix_en : mix_en_r;
  assign phase     = start_now ? i_cfg.mix_phase : phase_r;
  assign phase_k   = phase[31:29];

  // Raw code x stands for the converter level x + 1/2, carried in half LSBs
  assign level_i   = i_blanked ? '0 : {i_i, 1'b1};
  assign level_q   = i_blanked ? '0 : {i_q, 1'b1};
  assign raw_i     = MIX_W'(level_i);
  assign raw_q     = MIX_W'(level_q);
  assign table_cos = MIX_W'(phase_cos(phase_k));
  assign table_sin = MIX_W'(phase_sin(phase_k));

  always_comb begin
    if (mix_en) begin
      mixed_i = raw_i * table_cos + raw_q * table_sin;
      mixed_q = raw_q * table_cos - raw_i * table_sin;
    end else begin
      mixed_i = raw_i;
      mixed_q = raw_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else if (start_now) begin
      running_r <= 1'b1;
    end else if (stop_now) begin
      running_r <= 1'b0;
    end
  end

  // Blanked instants taken by the stream
  logic [31:0] blank_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_count_r <= '0;
    end else if (take && i_blanked) begin
      blank_count_r <= blank_count_r + 1'b1;
    end
  end

  assign o_blank_count = blank_count_r;

  // Settings are frozen at the start, and S_MIX_RATE applies per instant.
  // Level sums are in half LSBs, so the requantizer shifts by one more bit.
  always_ff @(posedge i_clk) begin
    if (start_now) begin
      mix_en_r <= i_cfg.mix_en;
      decim_r  <= i_cfg.decim_log2;
      shift_r  <= SHIFT_W'(i_cfg.shift) + 1'b1;
    end
    if (take) begin
      phase_r <= phase + i_cfg.mix_rate;
    end
  end

  // ---------------------------------------------------------------------------
  // Decimator
  // ---------------------------------------------------------------------------
  logic        dec_valid_r;
  logic        dec_start_r;
  logic        dec_stop_r;
  sidx_t       dec_index_r;
  mix_t        dec_i_r;
  mix_t        dec_q_r;

  logic  [2:0] group_pos_r;
  acc_t        acc_i_r;
  acc_t        acc_q_r;
  logic  [2:0] group_pos;
  logic  [2:0] group_last;
  logic        group_end;
  acc_t        sum_i;
  acc_t        sum_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      dec_start_r <= 1'b0;
      dec_stop_r  <= 1'b0;
    end else begin
      dec_valid_r <= take;
      dec_start_r <= start_now;
      dec_stop_r  <= stop_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      dec_index_r <= i_index;
      dec_i_r     <= mixed_i;
      dec_q_r     <= mixed_q;
    end
  end

  assign group_last = 3'((4'd1 << decim_r) - 4'd1);
  assign group_pos  = dec_start_r ? '0 : group_pos_r;
  assign group_end  = group_pos == group_last;

  always_comb begin
    if (group_pos == '0) begin
      sum_i = ACC_W'(dec_i_r);
      sum_q = ACC_W'(dec_q_r);
    end else begin
      sum_i = acc_i_r + ACC_W'(dec_i_r);
      sum_q = acc_q_r + ACC_W'(dec_q_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_pos_r <= '0;
    end else if (dec_valid_r) begin
      group_pos_r <= group_end ? '0 : group_pos + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_valid_r) begin
      acc_i_r <= sum_i;
      acc_q_r <= sum_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Requantizer
  // ---------------------------------------------------------------------------
  logic  req_valid_r;
  logic  req_start_r;
  logic  req_stop_r;
  sidx_t req_index_r;
  acc_t  req_i_r;
  acc_t  req_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_start_r <= 1'b0;
      req_stop_r  <= 1'b0;
    end else begin
      req_valid_r <= dec_valid_r && group_end;
      req_start_r <= dec_start_r;
      req_stop_r  <= dec_stop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_valid_r && group_end) begin
      req_i_r <= sum_i;
      req_q_r <= sum_q;
    end
    if (dec_start_r) begin
      req_index_r <= dec_index_r;
    end
  end

  function automatic logic [SAMPLE_BITS-1:0] requantize(input acc_t value,
                                                        input logic [SHIFT_W-1:0] shift);
    acc_t scaled;
    scaled = value >>> shift;
    if (scaled > SAT_MAX) begin
      scaled = SAT_MAX;
    end else if (scaled < SAT_MIN) begin
      scaled = SAT_MIN;
    end
    return scaled[SAMPLE_BITS-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // The start and stop pulses travel with their instants. The start pulse
  // therefore comes with sample 0 for a factor of 1 and d - 1 instants ahead
  // of it otherwise, and every sample of a run lies between its pulses.
  logic                    out_valid_r;
  logic                    out_start_r;
  logic                    out_stop_r;
  logic                    out_running_r;
  sidx_t                   out_index_r;
  logic  [SAMPLE_BITS-1:0] out_i_r;
  logic  [SAMPLE_BITS-1:0] out_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      out_start_r   <= 1'b0;
      out_stop_r    <= 1'b0;
      out_running_r <= 1'b0;
      out_index_r   <= '0;
    end else begin
      out_valid_r <= req_valid_r;
      out_start_r <= req_start_r;
      out_stop_r  <= req_stop_r;
      if (req_start_r) begin
        out_running_r <= 1'b1;
        out_index_r   <= req_index_r;
      end else if (req_stop_r) begin
        out_running_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      out_i_r <= requantize(req_i_r, shift_r);
      out_q_r <= requantize(req_q_r, shift_r);
    end
  end

  assign o_sample_valid = out_valid_r;
  assign o_sample.i     = RF_BITS'(signed'(out_i_r));
  assign o_sample.q     = RF_BITS'(signed'(out_q_r));
  assign o_start_pulse  = out_start_r;
  assign o_stop_pulse   = out_stop_r;
  assign o_running      = out_running_r;
  assign o_start_index  = out_index_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (MIX_MAX < (1 << (MIX_W - 1)) && 8 * MIX_MAX < (1 << (ACC_W - 1)))
    else $fatal(1, "dgn_fe_stream: mixer or accumulator width too small");
  end

  a_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_now |-> i_index[START_ALIGN-1:0] == '0)
  else $error("dgn_fe_stream: start index is not a multiple of 8");

  a_start_not_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_start_r && out_stop_r))
  else $error("dgn_fe_stream: start and stop in one cycle");

  a_mix_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> mixed_i <= MIX_W'(MIX_MAX) && mixed_i >= -MIX_W'(MIX_MAX)
      && mixed_q <= MIX_W'(MIX_MAX) && mixed_q >= -MIX_W'(MIX_MAX))
  else $error("dgn_fe_stream: mixed level beyond the mixer width");

  a_sample_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r |-> out_running_r || out_start_r)
  else $error("dgn_fe_stream: sample outside a run");
`endif

endmodule
