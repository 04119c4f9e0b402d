// =============================================================================
// tb_ram_1r1w_check.sv : random access check of one dgn_ram_1r1w instance
// =============================================================================

module tb_ram_1r1w_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 16,
    parameter int CYCLES = 20_000
) (
    input  logic i_clk,
    output logic o_done
);

  import dgn_tb_pkg::*;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  dgn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

`ifdef DGN_ASAP7_MACROS
  if (DEPTH * WIDTH > dgn_ram_pkg::FLOP_MAX_BITS) begin : g_report
    initial begin
      $display("dgn_ram_1r1w %0dx%0d: %0d x %0d macros of type %0d", DEPTH, WIDTH,
               dut.g_macros.ROWS, dut.g_macros.COLS, dut.g_macros.MACRO);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] model      [DEPTH];
  bit                      written    [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      known;
  int unsigned             collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  initial begin
    foreach (written[i]) written[i] = 1'b0;
    known      = 1'b0;
    collisions = 0;
  end

  // A read of the address written in the same clock returns the old word
  always @(posedge i_clk) begin
    if (known) begin
      check(rd_data == expected, $sformatf(
            "1r1w %0dx%0d read %h, expected %h", DEPTH, WIDTH, rd_data, expected));
    end
    if (rd_en) begin
      known    = written[rd_addr];
      expected = model[rd_addr];
      if (wr_en && wr_addr == rd_addr) collisions++;
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [ADDR_W-1:0] random_address();
    return
        ADDR_W'(($urandom_range(0, 1) != 0) ? $urandom_range(0, 3) : $urandom_range(0, DEPTH - 1));
  endfunction

  initial begin
    o_done  = 1'b0;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      wr_en   = $urandom_range(0, 99) < 60;
      rd_en   = $urandom_range(0, 99) < 60;
      wr_addr = random_address();
      rd_addr = random_address();
      wr_data = random_word();
    end
    @(negedge i_clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    check(collisions > 100, "too few reads of the address being written");
    o_done = 1'b1;
  end

endmodule
