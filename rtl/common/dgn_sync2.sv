// =============================================================================
// dgn_sync2.sv : two-flop level synchronizer
// =============================================================================

module dgn_sync2 #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  // A multi-bit input must be Gray coded or held stable across the crossing,
  // because the bits are sampled independently.
  (* async_reg = "true" *)logic [WIDTH-1:0] meta_r;
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_r;
  logic [WIDTH-1:0] sample;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= sample;
      sync_r <= meta_r;
    end
  end

  assign o_data = sync_r;

`ifdef SYNTHESIS
  assign sample = i_data;
`else
  // ---------------------------------------------------------------------------
  // Metastability model
  // ---------------------------------------------------------------------------
  // Simulation only. With +dgn_sync_jitter each bit of the latest input
  // change since the last edge is taken one clock late at random, as a first
  // flop that samples a change near its edge may resolve either way.
  logic    [WIDTH-1:0] seen;
  logic    [WIDTH-1:0] previous;
  logic    [WIDTH-1:0] late_r;
  logic    [WIDTH-1:0] uncertain;
  realtime             change_time;
  realtime             edge_time;
  bit                  jitter;

  initial begin
    jitter      = $test$plusargs("dgn_sync_jitter");
    change_time = 0;
    edge_time   = 0;
  end

  always @(i_data) begin
    previous    = seen;
    seen        = i_data;
    change_time = $realtime;
  end

  always @(posedge i_clk) begin
    edge_time <= $realtime;
  end

  always @(negedge i_clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      late_r[i] <= jitter && ($urandom_range(0, 1) != 0);
    end
  end

  assign uncertain = (jitter && change_time > edge_time) ? late_r & (i_data ^ previous) : '0;
  assign sample    = (i_data & ~uncertain) | (previous & uncertain);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_two_stage :
  assert property (@(posedge i_clk) (i_rst_n && !jitter) [* 3] |-> o_data == $past(i_data, 2))
  else $error("dgn_sync2: output is not the input delayed by two clocks");
`endif

endmodule
