// =============================================================================
// tb_dgn_fifo.sv : random traffic and reset test of dgn_fifo
// =============================================================================

module tb_dgn_fifo #(
    parameter int DEPTH   = 5,
    parameter int WIDTH   = 16,
    parameter bit OUT_REG = 1'b0
);

  import dgn_tb_pkg::*;

  localparam int COUNT_W = $clog2(DEPTH + 2);
  localparam int CAPACITY = DEPTH + int'(OUT_REG);
  localparam int CYCLES = 60_000;

  logic               clk;
  logic               rst_n;
  logic               wr_valid;
  logic               wr_ready;
  logic [  WIDTH-1:0] wr_data;
  logic               rd_valid;
  logic               rd_ready;
  logic [  WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] count;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  dgn_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(OUT_REG)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_data),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_ready),
      .o_rd_data (rd_data),
      .o_count   (count)
  );

  dgn_tb_watchdog #(.CYCLES(CYCLES * 2)) u_watchdog (.i_clk(clk));

  // ---------------------------------------------------------------------------
  // Reference queue and checks
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] model         [$];
  int unsigned             written;
  int unsigned             read;
  int unsigned             full_cycles;
  int unsigned             stalled_reads;

  initial begin
    written       = 0;
    read          = 0;
    full_cycles   = 0;
    stalled_reads = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!wr_ready, "no write accepted in reset");
      check(!rd_valid, "no read offered in reset");
      model.delete();
    end else begin
      check(int'(count) == model.size(), $sformatf("count %0d, expected %0d", count, model.size()));
      check(!wr_ready || model.size() < CAPACITY, "ready while full");
      check(wr_ready || model.size() >= DEPTH, "not ready with room left");
      check(!rd_valid || model.size() > 0, "valid while empty");
      if (!OUT_REG) begin
        check(rd_valid == (model.size() > 0), "valid does not follow the level");
      end
      if (!wr_ready) full_cycles++;
      if (rd_valid && !rd_ready) stalled_reads++;
      if (rd_valid && rd_ready) begin
        check(model.size() > 0 && rd_data == model[0], $sformatf(
              "read %h, expected %h", rd_data, model.size() > 0 ? model[0] : 'x));
        void'(model.pop_front());
        read++;
      end
      if (wr_valid && wr_ready) begin
        model.push_back(wr_data);
        written++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  int unsigned wr_percent;
  int unsigned rd_percent;

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    // first cycle after reset: offer a write and a read at once
    wr_valid = 1'b1;
    wr_data = random_word();
    rd_ready = 1'b1;
    #0.1;
    check(wr_ready, "write refused in the first cycle after reset");
    check(!rd_valid, "read offered in the first cycle after reset");
  endtask

  initial begin
    rst_n    = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    apply_reset(3);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        wr_percent = $urandom_range(10, 95);
        rd_percent = $urandom_range(10, 95);
      end
      if (cycle % 7919 == 7000) begin
        apply_reset($urandom_range(1, 3));
        continue;
      end
      @(negedge clk);
      if (!(wr_valid && !wr_ready)) begin
        wr_valid = $urandom_range(0, 99) < wr_percent;
        wr_data  = random_word();
      end
      rd_ready = $urandom_range(0, 99) < rd_percent;
    end

    // full rate: one word per clock once the pipeline is primed
    begin
      int unsigned read_before;
      read_before = 0;
      for (int cycle = 0; cycle < 220; cycle++) begin
        @(negedge clk);
        wr_valid = 1'b1;
        wr_data  = random_word();
        rd_ready = 1'b1;
        if (cycle == 20) read_before = read;
      end
      @(negedge clk);
      check(read - read_before == 200, $sformatf(
            "%0d words in 200 clocks at full rate", read - read_before));
    end

    // drain
    @(negedge clk);
    wr_valid = 1'b0;
    rd_ready = 1'b1;
    repeat (CAPACITY + 4) @(negedge clk);
    check(model.size() == 0 && !rd_valid && count == '0, "FIFO did not drain");
    check(full_cycles > 100, "traffic never filled the FIFO");
    check(stalled_reads > 100, "reads were never held off");
    $display("written %0d, read %0d, full cycles %0d", written, read, full_cycles);
    finish($sformatf("tb_dgn_fifo DEPTH=%0d WIDTH=%0d OUT_REG=%0d", DEPTH, WIDTH, OUT_REG));
  end

endmodule
