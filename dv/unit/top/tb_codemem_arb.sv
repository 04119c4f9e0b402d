// =============================================================================
// tb_codemem_arb.sv : dgn_codemem_arb unit testbench
// =============================================================================

module tb_codemem_arb;

  import dgn_pkg::*;
  import dgn_tb_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int ROUND = 6;  // code memory slots per access round
  localparam int RESET_AT = CYCLES / 2;
  localparam int WAIT_LIMIT = 48;  // the other requester's word, then its own
  localparam int REQUESTERS = 2;
  localparam int LOCK = 0;
  localparam int ACQ = 1;
  localparam int ACQ_QUIET = 4;

  // Percent of waiting acquisition requests withdrawn (+acq_kill_percent)
  int acq_kill_percent;

  typedef logic [CODEMEM_AW-1:0] addr_t;
  typedef logic [CODEMEM_DW-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.527 clk = ~clk;

  dgn_tb_watchdog #(.CYCLES(CYCLES + 1000)) u_watchdog (.i_clk(clk));

  logic  [REQUESTERS-1:0] req;
  addr_t [REQUESTERS-1:0] addr;
  logic  [REQUESTERS-1:0] rvalid;
  word_t [REQUESTERS-1:0] rdata;
  logic                   aux_req;
  addr_t                  aux_addr;
  logic                   aux_rvalid;
  word_t                  aux_rdata;

  dgn_codemem_arb dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_lock_req   (req[LOCK]),
      .i_lock_addr  (addr[LOCK]),
      .o_lock_rvalid(rvalid[LOCK]),
      .o_lock_rdata (rdata[LOCK]),
      .i_acq_req    (req[ACQ]),
      .i_acq_addr   (addr[ACQ]),
      .o_acq_rvalid (rvalid[ACQ]),
      .o_acq_rdata  (rdata[ACQ]),
      .o_aux_req    (aux_req),
      .o_aux_addr   (aux_addr),
      .i_aux_rvalid (aux_rvalid),
      .i_aux_rdata  (aux_rdata)
  );

  // ---------------------------------------------------------------------------
  // Code memory model
  // ---------------------------------------------------------------------------
  // One auxiliary slot per round of six clocks, skipped at random as when the
  // memory is not running, but never twice in a row, so a wait has a bound.
  // A word taken in the slot returns two clocks later, and its content is a
  // fixed function of the address.
  function automatic word_t content(input addr_t address);
    return {address, ~address, address ^ CODEMEM_AW'(16'h5a3c), 22'(address) * 22'd2654435};
  endfunction

  int    slot;
  logic  skipped_r;
  logic  take_r;
  addr_t take_addr_r;
  logic  out_valid_r;
  addr_t out_addr_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot        <= 0;
      skipped_r   <= 1'b0;
      take_r      <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      slot   <= (slot + 1) % ROUND;
      take_r <= 1'b0;
      if (slot == ROUND - 1) begin
        if (!skipped_r && ($urandom % 8) == 0) begin
          skipped_r <= 1'b1;
        end else begin
          skipped_r <= 1'b0;
          take_r    <= aux_req;
        end
      end
      take_addr_r <= aux_addr;
      out_valid_r <= take_r;
      out_addr_r  <= take_addr_r;
    end
  end

  assign aux_rvalid = out_valid_r;
  assign aux_rdata  = content(out_addr_r);

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------
  // Both hold a request until its word and may ask again in the clock of
  // the word, as the lock unit does. The acquisition requester also
  // withdraws at random, as a killed job does, and then waits ACQ_QUIET
  // clocks before it asks again.
  int served[REQUESTERS];
  int waited[REQUESTERS];
  int withdrawn;
  int quiet;
  int cycle;
  logic withdrew_r;

  task automatic next_request(input int who);
    bit ask;
    ask = ($urandom % 4) != 0;
    req[who]  <= ask;
    addr[who] <= addr_t'($urandom);
    waited[who] = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req        <= '0;
      withdrew_r <= 1'b0;
      quiet = 0;
      foreach (waited[who]) waited[who] = 0;
    end else begin
      withdrew_r <= 1'b0;
      for (int who = 0; who < REQUESTERS; who++) begin
        if (rvalid[who]) begin
          if (req[who]) begin
            check(rdata[who] == content(addr[who]), $sformatf(
                  "requester %0d: word of %h does not match its address", who, addr[who]));
            served[who]++;
          end else begin
            // A word can reach the replica only in the clock it withdraws
            check(who == ACQ && withdrew_r, $sformatf(
                  "requester %0d: word without a request", who));
          end
        end
        if (req[who]) begin
          waited[who]++;
          check(waited[who] <= WAIT_LIMIT, $sformatf(
                "requester %0d: request waited more than %0d clocks", who, WAIT_LIMIT));
        end
      end

      if (rvalid[LOCK] || !req[LOCK]) begin
        next_request(LOCK);
      end

      if (quiet != 0) begin
        quiet--;
      end else if (req[ACQ] && !rvalid[ACQ] && int'($urandom % 100) < acq_kill_percent) begin
        req[ACQ]   <= 1'b0;
        withdrew_r <= 1'b1;
        quiet = ACQ_QUIET;
        withdrawn++;
      end else if (rvalid[ACQ] || !req[ACQ]) begin
        next_request(ACQ);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("acq_kill_percent=%d", acq_kill_percent)) acq_kill_percent = 2;
    foreach (served[who]) served[who] = 0;
    withdrawn = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      rst_n <= (cycle != RESET_AT);
    end
    foreach (served[who]) begin
      check(served[who] > CYCLES / (8 * ROUND), $sformatf(
            "requester %0d: %0d words served", who, served[who]));
    end
    check(acq_kill_percent == 0 || withdrawn > 100, $sformatf("%0d withdrawals", withdrawn));
    $display("tb_codemem_arb: lock %0d, acquisition %0d words, %0d withdrawals", served[LOCK],
             served[ACQ], withdrawn);
    finish("tb_codemem_arb");
  end

endmodule
