// =============================================================================
// tb_dgn_sync.sv : pulse and word crossings in both directions with resets
// =============================================================================

module tb_dgn_sync;

  import dgn_tb_pkg::*;

  localparam realtime FAST_HALF = 1.5275;
  localparam realtime SLOW_HALF = 6.1095;

  logic fast_clk;
  logic slow_clk;
  logic fast_rst_n;
  logic slow_rst_n;
  logic quiet;
  logic send;

  initial begin
    fast_clk = 1'b0;
    forever #(FAST_HALF) fast_clk = ~fast_clk;
  end

  initial begin
    slow_clk = 1'b0;
    #0.77;
    forever #(SLOW_HALF) slow_clk = ~slow_clk;
  end

  dgn_tb_watchdog #(.CYCLES(1_000_000)) u_watchdog (.i_clk(fast_clk));

  // ---------------------------------------------------------------------------
  // Fast to slow and slow to fast
  // ---------------------------------------------------------------------------
  int pulses_sent[2];
  int pulses_seen[2];
  int words_sent [2];
  int words_seen [2];

  tb_sync_check u_fast_to_slow (
      .i_src_clk    (fast_clk),
      .i_src_rst_n  (fast_rst_n),
      .i_dst_clk    (slow_clk),
      .i_dst_rst_n  (slow_rst_n),
      .i_send       (send),
      .i_quiet      (quiet),
      .o_pulses_sent(pulses_sent[0]),
      .o_pulses_seen(pulses_seen[0]),
      .o_words_sent (words_sent[0]),
      .o_words_seen (words_seen[0])
  );

  tb_sync_check u_slow_to_fast (
      .i_src_clk    (slow_clk),
      .i_src_rst_n  (slow_rst_n),
      .i_dst_clk    (fast_clk),
      .i_dst_rst_n  (fast_rst_n),
      .i_send       (send),
      .i_quiet      (quiet),
      .o_pulses_sent(pulses_sent[1]),
      .o_pulses_seen(pulses_seen[1]),
      .o_words_sent (words_sent[1]),
      .o_words_seen (words_seen[1])
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Each reset of one side alone may lose the pulse or word in flight and
  // never adds one. Without resets every pulse and word arrives exactly once.
  int resets;

  task automatic settle();
    send = 1'b0;
    repeat (20) @(posedge slow_clk);
  endtask

  task automatic check_totals(input string when, input bit exact);
    for (int d = 0; d < 2; d++) begin
      int slack = exact ? 0 : resets;
      check(pulses_seen[d] <= pulses_sent[d] && pulses_seen[d] >= pulses_sent[d] - slack, $sformatf(
            "%s, direction %0d: %0d pulses sent, %0d seen, %0d resets",
            when,
            d,
            pulses_sent[d],
            pulses_seen[d],
            resets
            ));
      check(words_seen[d] <= words_sent[d] && words_seen[d] >= words_sent[d] - slack, $sformatf(
            "%s, direction %0d: %0d words sent, %0d seen, %0d resets",
            when,
            d,
            words_sent[d],
            words_seen[d],
            resets
            ));
    end
  endtask

  initial begin
    quiet      = 1'b0;
    send       = 1'b0;
    resets     = 0;
    fast_rst_n = 1'b0;
    slow_rst_n = 1'b0;
    repeat (4) @(negedge slow_clk);
    fast_rst_n = 1'b1;
    slow_rst_n = 1'b1;

    // traffic with no reset
    send = 1'b1;
    quiet = 1'b1;
    repeat (3000) @(negedge slow_clk);
    quiet = 1'b0;
    settle();
    check_totals("after quiet traffic", 1'b1);

    // one side at a time in mid-traffic
    send = 1'b1;
    for (int i = 0; i < 200; i++) begin
      repeat ($urandom_range(1, 40)) @(negedge slow_clk);
      resets++;
      if ($urandom_range(0, 1) != 0) begin
        @(negedge fast_clk);
        fast_rst_n = 1'b0;
        repeat ($urandom_range(1, 8)) @(negedge fast_clk);
        fast_rst_n = 1'b1;
      end else begin
        slow_rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge slow_clk);
        slow_rst_n = 1'b1;
      end
    end
    settle();
    check_totals("after resets", 1'b0);

    // quiet again: from here on the counts must advance together
    begin
      int pulse_gap[2];
      int word_gap [2];
      for (int d = 0; d < 2; d++) begin
        pulse_gap[d] = pulses_sent[d] - pulses_seen[d];
        word_gap[d]  = words_sent[d] - words_seen[d];
      end
      send  = 1'b1;
      quiet = 1'b1;
      repeat (3000) @(negedge slow_clk);
      quiet = 1'b0;
      settle();
      for (int d = 0; d < 2; d++) begin
        check(pulses_sent[d] - pulses_seen[d] == pulse_gap[d], $sformatf(
              "direction %0d lost pulses with no reset", d));
        check(words_sent[d] - words_seen[d] == word_gap[d], $sformatf(
              "direction %0d lost words with no reset", d));
        check(pulses_seen[d] > 1000 && words_seen[d] > 500, $sformatf(
              "direction %0d carried too little traffic", d));
      end
    end
    $display("pulses %0d/%0d and %0d/%0d, words %0d/%0d and %0d/%0d, %0d resets", pulses_seen[0],
             pulses_sent[0], pulses_seen[1], pulses_sent[1], words_seen[0], words_sent[0],
             words_seen[1], words_sent[1], resets);
    finish("tb_dgn_sync");
  end

endmodule
