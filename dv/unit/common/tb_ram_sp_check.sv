// =============================================================================
// tb_ram_sp_check.sv : random access check of one dgn_ram_sp instance
// =============================================================================

module tb_ram_sp_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 16,
    parameter int CYCLES = 20_000
) (
    input  logic i_clk,
    output logic o_done
);

  import dgn_tb_pkg::*;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  dgn_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

`ifdef DGN_ASAP7_MACROS
  if (DEPTH * WIDTH > dgn_ram_pkg::FLOP_MAX_BITS) begin : g_report
    initial begin
      $display("dgn_ram_sp %0dx%0d: %0d x %0d macros of type %0d", DEPTH, WIDTH, dut.g_macros.ROWS,
               dut.g_macros.COLS, dut.g_macros.MACRO);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] model    [DEPTH];
  bit               written  [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  initial begin
    foreach (written[i]) written[i] = 1'b0;
    known = 1'b0;
  end

  always @(posedge i_clk) begin
    if (known) begin
      check(rdata == expected, $sformatf(
            "sp %0dx%0d read %h, expected %h", DEPTH, WIDTH, rdata, expected));
    end
    if (en) begin
      known    = written[addr];
      expected = model[addr];
      if (we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Half of the accesses go to eight hot addresses so reads hit recent writes
  initial begin
    o_done = 1'b0;
    en     = 1'b0;
    we     = 1'b0;
    addr   = '0;
    wdata  = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      en = $urandom_range(0, 99) < 70;
      we = $urandom_range(0, 99) < 50;
      addr = ADDR_W
          '(($urandom_range(0, 1) != 0) ? $urandom_range(0, 7) : $urandom_range(0, DEPTH - 1));
      wdata = random_word();
    end
    @(negedge i_clk);
    en     = 1'b0;
    o_done = 1'b1;
  end

endmodule
