// =============================================================================
// tb_dgn_rr_arb.sv : round-robin order check of dgn_rr_arb
// =============================================================================

module tb_dgn_rr_arb #(
    parameter int N = 5
);

  import dgn_tb_pkg::*;

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int CYCLES = 50_000;

  logic               clk;
  logic               rst_n;
  logic [      N-1:0] request;
  logic               advance;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  dgn_rr_arb #(
      .N(N)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_request    (request),
      .i_advance    (advance),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  dgn_tb_watchdog #(.CYCLES(CYCLES * 2)) u_watchdog (.i_clk(clk));

  // ---------------------------------------------------------------------------
  // Reference: the first requester after the last one served
  // ---------------------------------------------------------------------------
  int last;
  int served[N];

  always @(posedge clk) begin
    if (!rst_n) begin
      last = N - 1;
    end else if (request != '0) begin
      int winner;
      winner = -1;
      for (int step = 1; step <= N && winner < 0; step++) begin
        if (request[(last+step)%N]) winner = (last + step) % N;
      end
      check(grant == N'(1) << winner, $sformatf(
            "request %b after %0d: grant %b", request, last, grant));
      check(int'(grant_index) == winner, "grant index does not match the grant");
      if (advance) begin
        last = winner;
        served[winner]++;
      end
    end else begin
      check(grant == '0, "grant without a request");
    end
  end

  initial begin
    foreach (served[i]) served[i] = 0;
    rst_n   = 1'b0;
    request = '0;
    advance = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n   = (cycle % 9973) != 5000;
      request = N'($urandom);
      advance = $urandom_range(0, 3) != 0;
    end
    foreach (served[i]) check(served[i] > CYCLES / (4 * N), $sformatf("requester %0d starved", i));
    finish($sformatf("tb_dgn_rr_arb N=%0d", N));
  end

endmodule
