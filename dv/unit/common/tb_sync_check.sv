// =============================================================================
// tb_sync_check.sv : traffic checks of dgn_pulse_sync and dgn_hs_sync
// =============================================================================

module tb_sync_check (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    input  logic i_send,
    input  logic i_quiet,
    output int   o_pulses_sent,
    output int   o_pulses_seen,
    output int   o_words_sent,
    output int   o_words_seen
);

  import dgn_tb_pkg::*;

  localparam int WIDTH = 24;

  // ---------------------------------------------------------------------------
  // Pulse crossing
  // ---------------------------------------------------------------------------
  logic pulse;
  logic pulse_busy;
  logic pulse_out;

  dgn_pulse_sync u_pulse (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_src_pulse(pulse),
      .o_src_busy (pulse_busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_dst_pulse(pulse_out)
  );

  initial begin
    o_pulses_sent = 0;
    o_pulses_seen = 0;
    pulse         = 1'b0;
  end

  always @(negedge i_src_clk) begin
    pulse <= i_send && i_src_rst_n && !pulse_busy && $urandom_range(0, 99) < 60;
  end

  always @(posedge i_src_clk) begin
    if (pulse && i_src_rst_n) o_pulses_sent++;
  end

  always @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) check(!pulse_out, "pulse delivered in destination reset");
    if (pulse_out) begin
      o_pulses_seen++;
      check(o_pulses_seen <= o_pulses_sent, $sformatf("%m: more pulses seen than sent"));
    end
  end

  // ---------------------------------------------------------------------------
  // Word crossing
  // ---------------------------------------------------------------------------
  logic               word_valid;
  logic   [WIDTH-1:0] word;
  logic               word_busy;
  logic               word_out_valid;
  logic   [WIDTH-1:0] word_out;
  logic   [WIDTH-1:0] next_word;
  longint             last_word;

  dgn_hs_sync #(
      .WIDTH(WIDTH)
  ) u_words (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_src_valid(word_valid),
      .i_src_data (word),
      .o_src_busy (word_busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_dst_valid(word_out_valid),
      .o_dst_data (word_out)
  );

  initial begin
    o_words_sent = 0;
    o_words_seen = 0;
    next_word    = '0;
    last_word    = -1;
    word_valid   = 1'b0;
  end

  assign word = next_word;

  always @(negedge i_src_clk) begin
    word_valid <= i_send && i_src_rst_n && !word_busy && $urandom_range(0, 99) < 60;
  end

  always @(posedge i_src_clk) begin
    if (word_valid && i_src_rst_n) begin
      next_word <= next_word + 1'b1;
      o_words_sent++;
    end
  end

  // Words of a quiet phase arrive in sequence from the first one it sends
  logic [WIDTH-1:0] quiet_first;
  bit               quiet_seen;

  always @(posedge i_quiet) begin
    quiet_first = next_word;
    quiet_seen  = 1'b0;
  end

  always @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) check(!word_out_valid, "word delivered in destination reset");
    if (word_out_valid) begin
      check(longint'(word_out) > last_word && word_out < next_word, $sformatf(
            "%m: word %0d after %0d with %0d sent", word_out, last_word, next_word));
      if (i_quiet) begin
        check(longint'(word_out) == (quiet_seen ? last_word + 1 : longint'(quiet_first)), $sformatf(
              "%m: word %0d after %0d with no reset", word_out, last_word));
        quiet_seen = 1'b1;
      end
      last_word = longint'(word_out);
      o_words_seen++;
    end
  end

endmodule
