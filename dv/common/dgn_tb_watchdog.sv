// =============================================================================
// dgn_tb_watchdog.sv : cycle watchdog for testbenches
// =============================================================================

module dgn_tb_watchdog #(
    parameter int unsigned CYCLES = 1_000_000
) (
    input logic i_clk
);

  longint unsigned count;

  initial count = 0;

  always @(posedge i_clk) begin
    count <= count + 1;
    if (count == longint'(CYCLES)) begin
      $fatal(1, "WATCHDOG: no end of test after %0d cycles", CYCLES);
    end
  end

endmodule
