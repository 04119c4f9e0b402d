// =============================================================================
// dgn_host_regs_global.sv : global control, status and interrupt registers
// =============================================================================

module dgn_host_regs_global
  import dgn_pkg::*;
  import dgn_reg_pkg::*;
  import dgn_host_pkg::*;
#(
    parameter int CHANNELS    = 64,
    parameter int STREAMS     = 4,
    parameter int SAMPLE_BITS = 4,
    parameter int FFT_MAX     = 8192
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic               i_write,
    input  logic               i_read,
    input  logic [AXIL_AW-1:2] i_addr,
    input  logic [       31:0] i_wdata,
    input  logic [        3:0] i_wstrb,
    output logic               o_hit,
    output logic [       31:0] o_rdata,

    // Settings
    output logic o_source,
    output logic o_backpressure,
    output logic o_util_clear,

    // Status
    input sidx_t                     i_index,
    input sidx_t                     i_offset,
    input logic                      i_offset_valid,
    input logic       [ STREAMS-1:0] i_gap_pulse,
    input logic                      i_any_stream_enabled,
    input logic                      i_cmd_refused,
    input logic                      i_cmd_reject_full,
    input ch_status_t [CHANNELS-1:0] i_ch_status,
    input logic       [CHANNELS-1:0] i_overrun_pulse,
    input logic       [        47:0] i_util_busy,
    input logic       [        47:0] i_util_elapsed,

    // Interrupt registers
    output logic [IRQ_BITS-1:0] o_irq_clear,
    output logic [IRQ_BITS-1:0] o_irq_enable_mask,
    output logic [IRQ_BITS-1:0] o_irq_enable_data,
    input  logic [IRQ_BITS-1:0] i_irq_status,
    input  logic [IRQ_BITS-1:0] i_irq_enable,
    output logic                o_ev_src_refused,
    output logic                o_ev_cmdq_full
);

  localparam int MASK_WORDS = MAX_CHANNELS / 32;
  localparam int FFT_LOG2 = $clog2(FFT_MAX);
  localparam logic [7:0] CHANNELS_FLD = 8'(CHANNELS);
  localparam logic [2:0] STREAMS_FLD = 3'(STREAMS);
  localparam logic [2:0] SBITS_FLD = 3'(SAMPLE_BITS);
  localparam logic [3:0] FFT_FLD = 4'(FFT_LOG2);
  localparam logic [31:0] PARAMS_VALUE = (32'(CHANNELS_FLD) << PARAMS_CHANNELS)
                                       | (32'(STREAMS_FLD) << PARAMS_STREAMS)
                                       | (32'(SBITS_FLD) << PARAMS_SAMPLE_BITS)
                                       | (32'(FFT_FLD) << PARAMS_FFT_LOG2);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic [           4:0] word;
  logic [          31:0] wmask;
  logic                  in_global;
  logic                  wr_ctrl;
  logic                  wr_status;
  logic                  wr_util_ctrl;
  logic                  wr_irq_status;
  logic                  wr_irq_enable;
  logic [MASK_WORDS-1:0] wr_overrun;

  assign word      = i_addr[6:2];
  assign wmask     = strobe_mask(i_wstrb);
  assign in_global = i_addr[19:7] == REG_ID[19:7];

  always_comb begin
    case (word)
      5'd0, 5'd1, 5'd2, 5'd3, 5'd4, 5'd5, 5'd6, 5'd7, 5'd8, 5'd9, 5'd10, 5'd11, 5'd12,
      5'd16, 5'd17, 5'd20, 5'd21, 5'd22, 5'd23, 5'd24, 5'd25, 5'd26, 5'd27, 5'd31:
      o_hit = in_global;
      default: o_hit = 1'b0;
    endcase
  end

  always_comb begin
    wr_ctrl       = i_write & o_hit & (word == REG_CTRL[6:2]);
    wr_status     = i_write & o_hit & (word == REG_STATUS[6:2]);
    wr_util_ctrl  = i_write & o_hit & (word == REG_UTIL_CTRL[6:2]);
    wr_irq_status = i_write & o_hit & (word == REG_IRQ_STATUS[6:2]);
    wr_irq_enable = i_write & o_hit & (word == REG_IRQ_ENABLE[6:2]);
    for (int w = 0; w < MASK_WORDS; w++) begin
      wr_overrun[w] = i_write & o_hit & (word == REG_OVERRUN0[6:2] + 5'(w));
    end
  end

  // ---------------------------------------------------------------------------
  // Control and status
  // ---------------------------------------------------------------------------
  logic               source_r;
  logic               backpressure_r;
  logic               src_refused_r;
  logic               cmdq_full_r;
  logic               cmd_refused_r;
  logic [STREAMS-1:0] gap_r;
  logic [       15:0] index_hi_r;
  logic [       15:0] busy_hi_r;
  logic [       15:0] elapsed_hi_r;
  logic               util_clear_r;
  logic               ev_src_refused_r;
  logic               ev_cmdq_full_r;
  logic               source_refused;
  logic [STREAMS-1:0] gap_clear;
  logic               status_clear;

  assign source_refused = wr_ctrl & i_wstrb[0] & (i_wdata[CTRL_SOURCE] != source_r)
                        & i_any_stream_enabled;
  assign status_clear = wr_status & i_wstrb[0];

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      gap_clear[s] = status_clear & i_wdata[STATUS_GAP0+s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_r         <= 1'b0;
      backpressure_r   <= 1'b1;
      src_refused_r    <= 1'b0;
      cmdq_full_r      <= 1'b0;
      cmd_refused_r    <= 1'b0;
      gap_r            <= '0;
      index_hi_r       <= '0;
      busy_hi_r        <= '0;
      elapsed_hi_r     <= '0;
      util_clear_r     <= 1'b0;
      ev_src_refused_r <= 1'b0;
      ev_cmdq_full_r   <= 1'b0;
    end else begin
      if (wr_ctrl && i_wstrb[0]) begin
        if (!source_refused) source_r <= i_wdata[CTRL_SOURCE];
        backpressure_r <= i_wdata[CTRL_BACKPRESSURE];
      end

      // Events win over clears
      src_refused_r <= (src_refused_r & ~(status_clear & i_wdata[STATUS_SRC_REFUSED]))
                     | source_refused;
      cmdq_full_r   <= (cmdq_full_r & ~(status_clear & i_wdata[STATUS_CMDQ_FULL]))
                     | i_cmd_reject_full;
      cmd_refused_r <= (cmd_refused_r & ~(status_clear & i_wdata[STATUS_CMD_REFUSED]))
                     | i_cmd_refused;
      gap_r <= (gap_r & ~gap_clear) | i_gap_pulse;

      // Upper halves captured by reads of the lower halves
      if (i_read && o_hit && (word == REG_INDEX_LO[6:2])) index_hi_r <= i_index[47:32];
      if (i_read && o_hit && (word == REG_UTIL_BUSY_LO[6:2])) busy_hi_r <= i_util_busy[47:32];
      if (i_read && o_hit && (word == REG_UTIL_ELAP_LO[6:2])) begin
        elapsed_hi_r <= i_util_elapsed[47:32];
      end

      util_clear_r     <= wr_util_ctrl & i_wstrb[0] & i_wdata[0];
      ev_src_refused_r <= source_refused;
      ev_cmdq_full_r   <= i_cmd_reject_full;
    end
  end

  // ---------------------------------------------------------------------------
  // Overrun flags
  // ---------------------------------------------------------------------------
  logic [CHANNELS-1:0] overrun_r;
  logic [        31:0] overrun_clear;

  always_comb begin
    overrun_clear = '0;
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (wr_overrun[w]) overrun_clear = i_wdata & wmask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        overrun_r[c] <= (overrun_r[c] & ~(wr_overrun[c/32] & overrun_clear[c%32]))
                      | i_overrun_pulse[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt register writes
  // ---------------------------------------------------------------------------
  logic [IRQ_BITS-1:0] irq_clear_r;
  logic [IRQ_BITS-1:0] irq_enable_mask_r;
  logic [IRQ_BITS-1:0] irq_enable_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_clear_r       <= '0;
      irq_enable_mask_r <= '0;
      irq_enable_data_r <= '0;
    end else begin
      irq_clear_r       <= wr_irq_status ? IRQ_BITS'(i_wdata & wmask) : '0;
      irq_enable_mask_r <= wr_irq_enable ? IRQ_BITS'(wmask) : '0;
      irq_enable_data_r <= IRQ_BITS'(i_wdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  logic [MAX_CHANNELS-1:0] overrun_wide;
  logic [MAX_CHANNELS-1:0] active_wide;
  logic [             3:0] status_gap;

  always_comb begin
    overrun_wide = '0;
    active_wide  = '0;
    status_gap   = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      overrun_wide[c] = overrun_r[c];
      active_wide[c]  = i_ch_status[c].active;
    end
    for (int s = 0; s < STREAMS; s++) status_gap[s] = gap_r[s];
  end

  always_comb begin
    case (word)
      REG_ID[6:2]:                o_rdata = ID_VALUE;
      REG_PARAMS[6:2]:            o_rdata = PARAMS_VALUE;
      REG_CTRL[6:2]:              o_rdata = {30'd0, backpressure_r, source_r};
      REG_STATUS[6:2]: begin
        o_rdata = {
          23'd0, i_offset_valid, status_gap, 1'b0, cmd_refused_r, cmdq_full_r, src_refused_r
        };
      end
      REG_INDEX_LO[6:2]:          o_rdata = i_index[31:0];
      REG_INDEX_HI[6:2]:          o_rdata = {16'd0, index_hi_r};
      REG_OFFSET_LO[6:2]:         o_rdata = i_offset[31:0];
      REG_OFFSET_HI[6:2]:         o_rdata = {16'd0, i_offset[47:32]};
      REG_UTIL_BUSY_LO[6:2]:      o_rdata = i_util_busy[31:0];
      REG_UTIL_BUSY_HI[6:2]:      o_rdata = {16'd0, busy_hi_r};
      REG_UTIL_ELAP_LO[6:2]:      o_rdata = i_util_elapsed[31:0];
      REG_UTIL_ELAP_HI[6:2]:      o_rdata = {16'd0, elapsed_hi_r};
      REG_IRQ_STATUS[6:2]:        o_rdata = 32'(i_irq_status);
      REG_IRQ_ENABLE[6:2]:        o_rdata = 32'(i_irq_enable);
      5'd20, 5'd21, 5'd22, 5'd23: o_rdata = overrun_wide[32*word[1:0]+:32];
      5'd24, 5'd25, 5'd26, 5'd27: o_rdata = active_wide[32*word[1:0]+:32];
      REG_VERSION[6:2]:           o_rdata = VERSION_VALUE;
      default:                    o_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_source          = source_r;
  assign o_backpressure    = backpressure_r;
  assign o_util_clear      = util_clear_r;
  assign o_irq_clear       = irq_clear_r;
  assign o_irq_enable_mask = irq_enable_mask_r;
  assign o_irq_enable_data = irq_enable_data_r;
  assign o_ev_src_refused  = ev_src_refused_r;
  assign o_ev_cmdq_full    = ev_cmdq_full_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_refusal_keeps_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) source_refused |=> $stable(source_r))
  else $error("dgn_host_regs_global: refused source change took effect");
`endif

endmodule
