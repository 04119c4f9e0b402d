// =============================================================================
// dgn_ring_reader_formal.sv : proof harness for dgn_ring_reader
// =============================================================================

// Harness flags start from declared values, because a proof has no reset
// before its first clock.
/* verilator lint_off PROCASSINIT */

module dgn_ring_reader_formal
  import dgn_pkg::*;
#(
    parameter  int SAMPLE_BITS = 2,
    localparam int WORD_W      = WORD_SAMPLES * 2 * SAMPLE_BITS
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_req_valid,
    input  blk_t i_req_block,
    input  logic i_ready,
    input  blk_t i_wblock,
    output logic o_req_ready,
    output logic o_valid,
    output logic o_last,
    output logic o_stale
);

  localparam int SLOT_W = 8;
  localparam int WORD_IDX_W = $clog2(BLOCK_WORDS);

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  ring_word_t                   word;
  logic                         rd_en;
  /* verilator lint_off UNUSEDSIGNAL */  // one stream is built
  stream_t                      rd_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [RING_ADDR_W-1:0] rd_addr;
  logic       [     SLOT_W-1:0] wslot;
  logic       [     WORD_W-1:0] rdata_r;

  dgn_ring_reader #(
      .STREAMS    (1),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_req_valid),
      .o_req_ready (o_req_ready),
      .i_req_stream('0),
      .i_req_block (i_req_block),
      .o_valid     (o_valid),
      .i_ready     (i_ready),
      .o_word      (word),
      .o_last      (o_last),
      .o_stale     (o_stale),
      .i_wblock    (i_wblock),
      .i_wslot     (wslot),
      .i_slot      (i_slot),
      .o_rd_en     (rd_en),
      .o_rd_stream (rd_stream),
      .o_rd_addr   (rd_addr),
      .i_rdata     (rdata_r)
  );

  // ---------------------------------------------------------------------------
  // Bank model
  // ---------------------------------------------------------------------------
  // Every word holds its own address in its low bits, so a delivered word
  // shows where it was read.
  always_ff @(posedge i_clk) begin
    if (rd_en) rdata_r <= WORD_W'(rd_addr);
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // W climbs by at most one a clock and stays below two laps of the ring, so
  // the slot of a block is its number less one lap at most.
  logic init_r = 1'b1;
  logic req_held_q = 1'b0;
  blk_t req_block_q;
  blk_t wblock_q;

  function automatic logic [SLOT_W-1:0] slot_of(input blk_t block);
    return (block >= BLK_W'(RING_BLOCKS)) ? SLOT_W'(block - BLK_W'(RING_BLOCKS)) : SLOT_W'(block);
  endfunction

  assign wslot = slot_of(i_wblock);

  always_ff @(posedge i_clk) begin
    init_r      <= 1'b0;
    req_held_q  <= i_rst_n && i_req_valid && !o_req_ready;
    req_block_q <= i_req_block;
    wblock_q    <= i_wblock;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (i_wblock < BLK_W'(2 * RING_BLOCKS));
    assume (i_req_block <= i_wblock);
    if (!init_r) assume (i_wblock == wblock_q || i_wblock == wblock_q + 1'b1);
    if (req_held_q) assume (i_req_valid && i_req_block == req_block_q);
  end

  // ---------------------------------------------------------------------------
  // Word placement
  // ---------------------------------------------------------------------------
  logic [RING_ADDR_W-1:0] seen_addr;
  logic                   place_en;
  logic                   index_ok;
  logic                   slot_ok;

  always_comb begin
    for (int n = 0; n < 3; n++) begin
      seen_addr[n*4+:2]   = word[n].q[1:0];
      seen_addr[n*4+2+:2] = word[n].i[1:0];
    end
  end

  assign place_en = i_rst_n && !init_r && o_valid;
  assign index_ok = seen_addr[WORD_IDX_W-1:0] == u_dut.u_reader_check.word_r;
  assign slot_ok = o_stale || seen_addr[RING_ADDR_W-1:WORD_IDX_W] == slot_of(
      u_dut.u_reader_check.block_r[0]
  );

  a_word_index :
  assert property (@(posedge i_clk) !place_en || index_ok);
  a_word_slot :
  assert property (@(posedge i_clk) !place_en || slot_ok);

endmodule

/* verilator lint_on PROCASSINIT */
