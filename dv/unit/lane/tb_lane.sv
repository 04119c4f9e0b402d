// =============================================================================
// tb_lane.sv : self-checking testbench of one lane with code memory
// =============================================================================

/* verilator lint_off DECLFILENAME */  // the channel class belongs to this testbench only
/* verilator lint_off UNUSEDSIGNAL */  // class fields and random words are wider than their use
/* verilator lint_off WIDTHEXPAND */  // stimulus arithmetic mixes int, longint and field widths
/* verilator lint_off WIDTHTRUNC */  // random values are cut to field widths on purpose
/* verilator lint_off PINCONNECTEMPTY */  // the auxiliary and host read returns are not used here

module tb_lane;

  import dgn_pkg::*;
  import tb_lane_model_pkg::*;

  localparam int WATCHDOG = 4_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset, run control
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;
  string test_name;
  int   seed;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $display("  lane state %0d %0d run %0d fire %0d words %0d cg_ready %b credit %0d dispatched %0d",
               dut.state_r[0], dut.state_r[1], dut.run_ptr_r, fires, dut.word_valid, dut.cg_ready,
               dut.credit_r, dispatched);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // DUT and code memory
  // ---------------------------------------------------------------------------
  logic                  disp_valid;
  logic                  disp_ready;
  dispatch_t             disp;
  logic                  rd_req_valid;
  logic                  rd_req_ready;
  stream_t               rd_req_stream;
  blk_t                  rd_req_block;
  logic                  rd_valid;
  logic                  rd_ready;
  ring_word_t            rd_word;
  logic                  rd_last;
  logic                  rd_stale;
  logic                  cm_req;
  logic [CODEMEM_AW-1:0] cm_addr;
  logic [LANES-1:0]      cm_rvalid;
  logic [LANES-1:0][CODEMEM_DW-1:0] cm_rdata;
  logic                  ev_valid;
  logic                  ev_ready;
  event_t                ev;
  logic                  wb_valid;
  logic                  wb_ready;
  writeback_t            wb;
  logic                  busy;
  logic                  host_valid;
  logic                  host_ready;
  logic [CODEMEM_AW-1:0] host_addr;
  logic [CODEMEM_DW-1:0] host_wdata;

  dgn_lane #(
    .LANE_ID (0)
  ) dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_disp_valid    (disp_valid),
    .o_disp_ready    (disp_ready),
    .i_disp          (disp),
    .o_rd_req_valid  (rd_req_valid),
    .i_rd_req_ready  (rd_req_ready),
    .o_rd_req_stream (rd_req_stream),
    .o_rd_req_block  (rd_req_block),
    .i_rd_valid      (rd_valid),
    .o_rd_ready      (rd_ready),
    .i_rd_word       (rd_word),
    .i_rd_last       (rd_last),
    .i_rd_stale      (rd_stale),
    .o_cm_req        (cm_req),
    .o_cm_addr       (cm_addr),
    .i_cm_rvalid     (cm_rvalid[0]),
    .i_cm_rdata      (cm_rdata[0]),
    .o_ev_valid      (ev_valid),
    .i_ev_ready      (ev_ready),
    .o_ev            (ev),
    .o_wb_valid      (wb_valid),
    .i_wb_ready      (wb_ready),
    .o_wb            (wb),
    .o_busy          (busy)
  );

  dgn_codemem u_codemem (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cm_req      ({3'b000, cm_req}),
    .i_cm_addr     ({{3{14'd0}}, cm_addr}),
    .o_cm_rvalid   (cm_rvalid),
    .o_cm_rdata    (cm_rdata),
    .i_aux_req     (1'b0),
    .i_aux_addr    ('0),
    .o_aux_rvalid  (),
    .o_aux_rdata   (),
    .i_host_valid  (host_valid),
    .o_host_ready  (host_ready),
    .i_host_we     (1'b1),
    .i_host_addr   (host_addr),
    .i_host_wdata  (host_wdata),
    .o_host_rvalid (),
    .o_host_rdata  ()
  );

  // ---------------------------------------------------------------------------
  // Test channels
  // ---------------------------------------------------------------------------
  class tb_chan;
    chan_model   m;
    ctx_t        ctx;
    session_t    session;
    gen_t        gen;
    int          blocks_left;
    bit          in_flight;
    event_t      expect_ev[$];
    ctx_arch_t   expect_arch;
    int          expect_dumps;
    bit          expect_stale;
    int          stale_word[longint];   // block -> first stale word
    bit          updates;
    chan_model   saved;                 // model and context at dispatch, for a reset
    ctx_t        saved_ctx;
  endclass

  code_image   image;
  tb_chan      chans[int];
  int          chan_order[$];
  int          next_free_word;
  int          ev_ready_pct;
  int          wb_ready_pct;
  int          ring_gap_pct;
  int          total_events;
  int          dump_pos_hits[4];
  int          level_pairs[$];      // first channel of each pair, the second is one above
  event_t      level_dumps[int][$];
  int          tick_pos_hits[4];
  int          edge_hits;

  function automatic longint urandom(longint lo, longint hi);
    longint unsigned r;
    r = {$urandom, $urandom};
    return lo + longint'(r % longint'(hi - lo + 1));
  endfunction

  function automatic int alloc_words(int n);
    int base = next_free_word;
    next_free_word += n;
    if (next_free_word > 16384) $fatal(1, "tb: code memory exhausted");
    return base;
  endfunction

  // Random or all-zero code of n chips at a fresh memory region
  function automatic int put_code(int n, bit zero);
    int base = alloc_words((n + 63) / 64);
    for (int w = 0; w < (n + 63) / 64; w++) begin
      image.word[base + w] = zero ? 64'd0 : {$urandom, $urandom};
    end
    return base;
  endfunction

  function automatic comp_cfg_t lfsr_ca(int prn, int sec_len, bit sec_zero);
    comp_cfg_t c;
    c          = '0;
    c.src      = SRC_LFSR;
    c.a_len    = 4'd10;
    c.b_len    = 4'd10;
    c.a_taps   = 14'h204;
    c.b_taps   = 14'h3A6;
    c.a_init   = 14'h3FF;
    c.b_init   = 14'(gps_g2_init(prn));
    c.sec_len  = SECLEN_W'(sec_len);
    c.sec_base = CODEMEM_AW'(put_code(sec_len, sec_zero));
    return c;
  endfunction

  function automatic comp_cfg_t lfsr_random(int sec_len);
    comp_cfg_t c;
    c          = '0;
    c.src      = SRC_LFSR;
    c.a_len    = 4'(urandom(2, 14));
    c.b_len    = 4'(urandom(2, 14));
    c.a_taps   = 14'($urandom) | (14'd1 << (c.a_len - 1));
    c.b_taps   = 14'($urandom) | (14'd1 << (c.b_len - 1));
    c.a_init   = 14'($urandom) | 14'd1;
    c.b_init   = 14'($urandom) | 14'd1;
    c.sec_len  = SECLEN_W'(sec_len);
    c.sec_base = CODEMEM_AW'(put_code(sec_len, 1'b0));
    return c;
  endfunction

  function automatic comp_cfg_t memory_code(int len, int sec_len);
    comp_cfg_t c;
    c          = '0;
    c.src      = SRC_MEMORY;
    c.mem_base = CODEMEM_AW'(put_code(len, 1'b0));
    c.sec_len  = SECLEN_W'(sec_len);
    c.sec_base = CODEMEM_AW'(put_code(sec_len, 1'b0));
    return c;
  endfunction

  function automatic ch_cfg_t base_cfg(int len);
    ch_cfg_t c;
    c            = '0;
    c.stream     = stream_t'(urandom(0, 3));
    c.code_len   = CHIP_W'(len);
    c.integ      = INTEG_W'(urandom(1, 4));
    c.data_integ = INTEG_W'(urandom(1, 3));
    c.spacing1   = SPACING_W'(urandom(52, 1024));
    c.spacing2   = SPACING_W'(urandom(52, 1024));
    return c;
  endfunction

  // Register a channel with its start context
  function automatic tb_chan add_chan(int ch, ch_cfg_t cfg, int blocks, int unsigned code_rate,
                                      longint unsigned first_block);
    tb_chan t = new();
    chan_model m = new(ch, cfg, image);
    t.m           = m;
    t.blocks_left = blocks;
    t.session     = session_t'($urandom);
    t.gen         = gen_t'($urandom);

    m.carr      = {32'd0, $urandom};
    m.rate      = $urandom;
    m.frac      = $urandom;
    m.code_rate = code_rate;
    m.code_step = 0;
    m.chip      = urandom(0, int'(cfg.code_len) - 1);
    m.sec[0]    = urandom(0, int'(cfg.comp[0].sec_len) - 1);
    m.sec[1]    = cfg.pair ? urandom(0, int'(cfg.comp[1].sec_len) - 1) : urandom(0, 1023);
    m.integ[0]  = urandom(0, int'(cfg.integ) - 1);
    m.integ[1]  = cfg.pair ? urandom(0, int'(cfg.data_integ) - 1) : urandom(0, 31);
    m.epoch     = 0;
    m.first[0]  = 1;
    m.first[1]  = 1;
    m.periods[0] = 0;
    m.periods[1] = 0;
    m.noise     = 16'h4000 | ch;
    m.nts       = 64'hFFFF_FFFF_FFFF;
    m.tick_num  = int'($urandom % 65536);
    m.tick_step = 65536;
    for (int tap = 0; tap < 6; tap++) begin
      m.sums[tap][0] = 0;
      m.sums[tap][1] = 0;
    end

    t.ctx.priv = {20{$urandom}};
    t.ctx.arch = '0;
    t.ctx.arch.next_block = blk_t'(first_block);
    t.ctx.arch.fresh = 1'b1;
    for (int k = 0; k < 2; k++) begin
      int prev = (m.chip == 0) ? int'(cfg.code_len) - 1 : m.chip - 1;
      t.ctx.arch.start_state[k] = m.lfsr_state_at(k, prev);
    end
    chans[ch] = t;
    chan_order.push_back(ch);
    return t;
  endfunction

  // Copy the model's architectural state into the context the lane gets
  function automatic void arch_from_model(tb_chan t);
    chan_model m = t.m;
    t.ctx.arch.carr_phase     = m.carr[31:0];
    t.ctx.arch.carr_cycles    = m.carr[63:32];
    t.ctx.arch.carr_rate      = m.rate;
    t.ctx.arch.code_frac      = m.frac;
    t.ctx.arch.code_rate      = m.code_rate;
    t.ctx.arch.code_step      = m.code_step;
    t.ctx.arch.chip_idx       = CHIP_W'(m.chip);
    t.ctx.arch.sec_idx[0]     = SEC_W'(m.sec[0]);
    t.ctx.arch.sec_idx[1]     = SEC_W'(m.sec[1]);
    t.ctx.arch.integ_cnt[0]   = INTEG_W'(m.integ[0]);
    t.ctx.arch.integ_cnt[1]   = INTEG_W'(m.integ[1]);
    t.ctx.arch.epoch_cnt      = m.epoch;
    t.ctx.arch.next_tick_sidx = sidx_t'(m.nts);
    t.ctx.arch.next_tick_num  = 16'(m.tick_num);
    t.ctx.arch.first_integ    = m.first[0];
  endfunction

  // Loop-style update applied at dispatch, as the scheduler would
  function automatic void random_update(tb_chan t);
    chan_model m = t.m;
    int pick = urandom(0, 3);
    if (pick == 0) return;
    m.rate = $urandom;
    m.code_rate = (m.code_rate & 32'h7FFF_FFFF) + 32'(urandom(-100000, 100000));
    m.code_step = 32'(urandom(-8_000_000, 8_000_000));
    if (pick == 3) begin
      for (int k = 0; k < (m.cfg.pair ? 2 : 1); k++) begin
        m.sec[k] = (m.sec[k] + urandom(0, 40)) % m.sec_len(k);
      end
      m.integ[0] = (m.integ[0] + urandom(0, 5)) % int'(m.cfg.integ);
      if (m.cfg.pair) m.integ[1] = (m.integ[1] + urandom(0, 5)) % int'(m.cfg.data_integ);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test setups
  // ---------------------------------------------------------------------------
  // Put the first epoch of a channel on stream sample target_n of its first block
  function automatic void place_epoch(tb_chan t, int target_n);
    chan_model m = t.m;
    longint unsigned total;
    m.frac = 32'(-(longint'(target_n) * longint'(m.code_rate)));
    total  = (longint'(m.frac) + longint'(target_n) * longint'(m.code_rate)) >> 32;
    m.chip = int'(m.code_len) - int'(total);
    for (int k = 0; k < 2; k++) begin
      int prev = (m.chip == 0) ? m.code_len - 1 : m.chip - 1;
      t.ctx.arch.start_state[k] = m.lfsr_state_at(k, prev);
    end
  endfunction

  function automatic void setup();
    int blocks = 6;
    ev_ready_pct = 70;
    wb_ready_pct = 70;
    ring_gap_pct = 20;
    case (test_name)
      "nco_swap": begin
        for (int ch = 0; ch < 6; ch++) begin
          ch_cfg_t cfg = base_cfg(1023);
          tb_chan t;
          cfg.integ = INTEG_W'(urandom(1, 4));
          cfg.comp[0] = lfsr_ca(urandom(1, 32), 20, 1'b1);
          t = add_chan(ch * 7, cfg, 30, 32'(urandom(1_000_000_000, 3_500_000_000)), urandom(0, 5));
          t.updates = 1;
        end
      end
      "epoch_edge", "dump_sweep": begin
        int targets[8] = '{1021, 1022, 1023, 1024, 1025, 2047, 2048, 1026};
        for (int ch = 0; ch < 8; ch++) begin
          ch_cfg_t cfg = base_cfg(1023);
          tb_chan t;
          cfg.integ = 1;
          cfg.comp[0] = lfsr_ca(ch + 1, 20, 1'b1);
          t = add_chan(ch, cfg, (test_name == "dump_sweep") ? 20 : 4,
                       32'(urandom(1_000_000_000, (test_name == "dump_sweep") ? 3_900_000_000 : 2_000_000_000)),
                       urandom(0, 3));
          if (test_name == "epoch_edge") place_epoch(t, targets[ch]);
          else place_epoch(t, urandom(0, 1023));
        end
        // short codes put several epochs into one block
        if (test_name == "dump_sweep") begin
          for (int ch = 8; ch < 14; ch++) begin
            ch_cfg_t cfg = base_cfg(urandom(5, 400));
            cfg.integ   = INTEG_W'(urandom(1, 3));
            cfg.comp[0] = ch[0] ? memory_code(int'(cfg.code_len), urandom(1, 200))
                                : lfsr_random(urandom(1, 200));
            void'(add_chan(ch, cfg, 10, 32'(urandom(300_000_000, 4_000_000_000)), urandom(0, 3)));
          end
        end
      end
      "back2back": begin
        ev_ready_pct = 100;
        wb_ready_pct = 100;
        ring_gap_pct = 0;
        for (int ch = 0; ch < 4; ch++) begin
          ch_cfg_t cfg = base_cfg(1023);
          cfg.integ = 1;
          cfg.comp[0] = lfsr_ca(ch + 3, 20, 1'b1);
          void'(add_chan(ch + 10, cfg, 8, 32'(urandom(400_000_000, 2_000_000_000)), 0));
        end
        // memory-code pairs compete for the code memory slot during prefetch
        for (int ch = 0; ch < 2; ch++) begin
          ch_cfg_t cfg = base_cfg(urandom(1023, 10230));
          cfg.pair       = 1'b1;
          cfg.integ      = 1;
          cfg.data_integ = 1;
          cfg.comp[0]    = memory_code(int'(cfg.code_len), urandom(2, 1024));
          cfg.comp[1]    = memory_code(int'(cfg.code_len), urandom(2, 1024));
          void'(add_chan(ch + 20, cfg, 8, 32'(urandom(2_000_000_000, 4_000_000_000)), 0));
        end
      end
      "gold_ca": begin
        for (int prn = 1; prn <= 32; prn++) begin
          ch_cfg_t cfg = base_cfg(1023);
          cfg.comp[0] = lfsr_ca(prn, 20, 1'b1);
          void'(add_chan(prn + 40, cfg, 6, 32'(urandom(1_500_000_000, 4_000_000_000)), 0));
        end
        for (int ch = 0; ch < 6; ch++) begin
          ch_cfg_t cfg = base_cfg(urandom(1023, 10230));
          cfg.comp[0] = memory_code(int'(cfg.code_len), urandom(1, 100));
          void'(add_chan(ch, cfg, 4, 32'(urandom(500_000_000, 4_000_000_000)), 0));
        end
        for (int ch = 0; ch < 3; ch++) begin
          ch_cfg_t cfg = base_cfg(urandom(5, 300));
          cfg.comp[0] = (ch == 0) ? memory_code(int'(cfg.code_len), urandom(1, 1024))
                                  : lfsr_random(urandom(1, 1024));
          void'(add_chan(ch + 20, cfg, 4, 32'(urandom(500_000_000, 4_000_000_000)), 0));
        end
      end
      "boc": begin
        int ratios[6] = '{2, 1, 5, 12, 31, 2};
        for (int ch = 0; ch < 6; ch++) begin
          ch_cfg_t cfg = base_cfg(urandom(300, 1023));
          cfg.integ     = 1;
          cfg.boc_en    = 1'b1;
          cfg.boc_cos   = ch[0];
          cfg.boc_ratio = BOC_RATIO_W'(ratios[ch]);
          cfg.comp[0]   = memory_code(int'(cfg.code_len), urandom(1, 50));
          void'(add_chan(ch + 60, cfg, 8, 32'(urandom(1_000_000_000, 3_000_000_000)), 0));
        end
      end
      "pair": begin
        for (int ch = 0; ch < 5; ch++) begin
          ch_cfg_t cfg = base_cfg(urandom(300, 1500));
          tb_chan t;
          cfg.pair       = 1'b1;
          cfg.integ      = INTEG_W'(urandom(1, 6));
          cfg.data_integ = INTEG_W'(urandom(1, 3));
          cfg.boc_en     = ch[0];
          cfg.boc_ratio  = 5'd2;
          cfg.comp[0]    = (ch == 1) ? lfsr_random(urandom(2, 100)) : memory_code(int'(cfg.code_len), urandom(2, 100));
          cfg.comp[1]    = (ch == 2) ? lfsr_random(urandom(2, 100)) : memory_code(int'(cfg.code_len), urandom(2, 100));
          t = add_chan(ch + 70, cfg, 16, 32'(urandom(1_500_000_000, 3_500_000_000)), 0);
          t.updates = 1;
        end
      end
      "stale": begin
        for (int ch = 0; ch < 6; ch++) begin
          ch_cfg_t cfg = base_cfg(1023);
          tb_chan t;
          cfg.integ = 1;
          cfg.comp[0] = lfsr_ca(ch + 5, 20, 1'b1);
          t = add_chan(ch + 80, cfg, urandom(1, 4), 32'(urandom(1_000_000_000, 3_000_000_000)), ch * 10);
          t.m.nts = urandom(0, 4095);
          t.m.tick_step = 1024;
          t.stale_word[0] = urandom(0, 15);
        end
      end
      "reset": begin
        for (int ch = 0; ch < 5; ch++) begin
          ch_cfg_t cfg = base_cfg(urandom(300, 1023));
          tb_chan t;
          cfg.integ = INTEG_W'(urandom(1, 3));
          cfg.pair  = ch[0];
          cfg.comp[0] = memory_code(int'(cfg.code_len), urandom(1, 100));
          cfg.comp[1] = lfsr_random(urandom(1, 100));
          t = add_chan(ch + 100, cfg, 25, 32'(urandom(1_000_000_000, 3_000_000_000)), urandom(0, 9));
          t.updates     = 1;
          t.m.nts       = urandom(0, 4095);
          t.m.tick_step = 2048 + urandom(1, 100);
        end
      end
      "event_stall": begin
        // Short codes with one-period dumps, pair mode and ticks put up to
        // three events into many beats while the event queue takes few.
        ev_ready_pct = 15;
        for (int ch = 0; ch < 4; ch++) begin
          ch_cfg_t cfg = base_cfg(urandom(5, 24));
          tb_chan t;
          cfg.pair       = ch[0];
          cfg.integ      = 1;
          cfg.data_integ = 1;
          cfg.comp[0]    = lfsr_random(urandom(1, 200));
          cfg.comp[1]    = memory_code(int'(cfg.code_len), urandom(1, 200));
          t = add_chan(ch + 110, cfg, 6, 32'(urandom(2_000_000_000, 4_000_000_000)), urandom(0, 3));
          t.m.nts       = urandom(0, 1023);
          t.m.tick_step = 1024 + urandom(0, 3);
        end
      end
      "levels": begin
        // Channels alike but for their streams, whose constant samples have
        // levels of opposite sign, give opposite sums on every tap but AUX
        // (the noise register starts from the channel number).
        fixed_sample[0] = 8'hFF;  // codes -1, -1
        fixed_sample[1] = 8'h00;  // codes 0, 0
        fixed_sample[2] = 8'hE1;  // codes -2, 1
        fixed_sample[3] = 8'h1E;  // codes 1, -2
        for (int pair = 0; pair < 4; pair++) begin
          ch_cfg_t cfg = base_cfg(1023);
          tb_chan a;
          tb_chan b;
          int ch = 120 + 2 * pair;
          int unsigned code_rate = 32'(urandom(64'd2_000_000_000, 64'd4_000_000_000));
          cfg.integ   = 1;
          cfg.comp[0] = lfsr_ca(pair + 1, 20, 1'b1);
          cfg.stream  = stream_t'(2 * (pair % 2));
          a = add_chan(ch, cfg, 16, code_rate, 0);
          cfg.stream  = stream_t'(2 * (pair % 2) + 1);
          b = add_chan(ch + 1, cfg, 16, code_rate, 0);
          b.m.carr    = a.m.carr;
          b.m.rate    = a.m.rate;
          b.m.frac    = a.m.frac;
          b.m.chip    = a.m.chip;
          b.m.sec     = a.m.sec;
          b.m.integ   = a.m.integ;
          b.ctx.arch.start_state = a.ctx.arch.start_state;
          level_pairs.push_back(ch);
        end
      end
      "tick_sweep": begin
        for (int ch = 0; ch < 5; ch++) begin
          ch_cfg_t cfg = base_cfg(1023);
          tb_chan t;
          cfg.comp[0] = lfsr_ca(ch + 9, 20, 1'b1);
          cfg.integ   = 1;
          t = add_chan(ch + 90, cfg, 14, 32'(urandom(600_000_000, 1_500_000_000)), 0);
          t.m.nts       = urandom(0, 1023);
          t.m.tick_step = 1024 + urandom(1, 3) + 4 * urandom(0, 8);
        end
        // tick latches next to the first epoch, in the same beat or on the same sample
        for (int ch = 5; ch < 14; ch++) begin
          ch_cfg_t cfg = base_cfg(1023);
          tb_chan t;
          int target = 4 * urandom(2, 250) + 1;
          cfg.comp[0] = lfsr_ca(ch + 9, 20, 1'b1);
          cfg.integ   = 1;
          cfg.pair    = ch[0];
          if (cfg.pair) begin
            cfg.data_integ = 1;
            cfg.comp[1] = memory_code(1023, urandom(1, 40));
          end
          t = add_chan(ch + 90, cfg, 2, 32'(urandom(600_000_000, 1_500_000_000)), 0);
          place_epoch(t, target);
          t.m.nts       = target + (ch % 4) - 1;
          t.m.tick_step = 1024 + 5;
        end
      end
      default: $fatal(1, "tb: unknown test %s", test_name);
    endcase

    foreach (chans[ch]) arch_from_model(chans[ch]);
  endfunction

  // ---------------------------------------------------------------------------
  // Code memory load through the host slot
  // ---------------------------------------------------------------------------
  task automatic load_code_memory();
    foreach (image.word[addr]) begin
      @(negedge clk);
      host_valid = 1'b1;
      host_addr  = CODEMEM_AW'(addr);
      host_wdata = image.word[addr];
      forever begin
        bit ready = host_ready;
        @(posedge clk);
        if (ready) break;
        @(negedge clk);
      end
    end
    @(negedge clk);
    host_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Ring model: two queued requests, words in order
  // ---------------------------------------------------------------------------
  typedef struct {
    int          stream;
    longint      block;
  } ring_req_t;

  ring_req_t ring_q[$];
  int        ring_word_idx;
  int        stale_from[string];

  assign rd_req_ready = rst_n && ring_q.size() < 2;

  // Like the ring reader's output queue, the model can present the next word
  // in the clock after a word is taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_q.delete();
      rd_valid      <= 1'b0;
      ring_word_idx <= 0;
    end else begin
      int next_idx;
      next_idx = ring_word_idx;
      if (rd_req_valid && rd_req_ready) begin
        ring_q.push_back('{int'(rd_req_stream), longint'(rd_req_block)});
      end
      if (rd_valid && rd_ready) begin
        rd_valid <= 1'b0;
        if (ring_word_idx == 15) begin
          void'(ring_q.pop_front());
          next_idx = 0;
        end else begin
          next_idx = ring_word_idx + 1;
        end
        ring_word_idx <= next_idx;
      end
      if ((!rd_valid || rd_ready) && ring_q.size() > 0 && urandom(1, 100) > ring_gap_pct) begin
        string key;
        key      = $sformatf("%0d/%0d", ring_q[0].stream, ring_q[0].block);
        rd_valid <= 1'b1;
        rd_word  <= ring_word(ring_q[0].stream, longint'(ring_q[0].block), next_idx);
        rd_last  <= next_idx == 15;
        rd_stale <= stale_from.exists(key) && next_idx >= stale_from[key];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler model
  // ---------------------------------------------------------------------------
  int dispatched;
  bit dispatching;
  bit hold_dispatch;
  int resets;

  // Core reset in mid-traffic: blocks in flight are lost and dispatched again
  // from the last written-back context.
  task automatic reset_pulses(int count);
    for (int r = 0; r < count; r++) begin
      repeat (urandom(2000, 9000)) @(negedge clk);
      hold_dispatch = 1;
      while (dispatching) @(negedge clk);
      rst_n = 1'b0;
      repeat (urandom(1, 6)) @(negedge clk);
      foreach (chans[ch]) begin
        tb_chan t = chans[ch];
        if (t.in_flight) begin
          t.m         = t.saved;
          t.ctx       = t.saved_ctx;
          t.in_flight = 0;
          t.expect_ev.delete();
        end
      end
      resets++;
      rst_n = 1'b1;
      hold_dispatch = 0;
    end
  endtask

  // Nothing leaves the lane while it is in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2 && $past(!rst_n)) begin
      if (disp_ready || rd_req_valid || ev_valid || wb_valid || cm_req || busy) begin
        $display("ERROR: lane output active during reset at cycle %0d", cycle);
        errors++;
      end
    end
  end

  task automatic dispatcher();
    int rr = 0;
    forever begin
      tb_chan t;
      int     pick = -1;
      for (int n = 0; n < chan_order.size(); n++) begin
        int ch = chan_order[(rr + n) % chan_order.size()];
        if (!chans[ch].in_flight && chans[ch].blocks_left > 0) begin
          pick = ch;
          rr = (rr + n + 1) % chan_order.size();
          break;
        end
      end
      if (pick < 0 || hold_dispatch) begin
        @(negedge clk);
        continue;
      end
      dispatching = 1;
      t = chans[pick];

      // context at dispatch
      if (t.updates && !t.ctx.arch.fresh) begin
        random_update(t);
        arch_from_model(t);
      end
      begin
        longint unsigned block = longint'(t.ctx.arch.next_block);
        int sw = t.stale_word.exists(t.blocks_left - 1) ? t.stale_word[t.blocks_left - 1] : 16;
        dispatch_t d;
        if (sw < 16) stale_from[$sformatf("%0d/%0d", t.m.cfg.stream, block)] = sw;
        d            = '0;
        d.channel    = ch_t'(pick);
        d.session    = t.session;
        d.gen        = t.gen;
        d.stream     = t.m.cfg.stream;
        d.block      = blk_t'(block);
        d.tick_step  = sidx_t'(t.m.tick_step);
        d.cfg        = t.m.cfg;
        d.ctx        = t.ctx;

        // expected results
        t.saved     = new t.m;
        t.saved_ctx = t.ctx;
        t.m.run_block(block, t.session, t.gen, sw);
        foreach (t.m.events[e]) t.expect_ev.push_back(t.m.events[e]);
        t.expect_dumps = t.m.pilot_dumps;
        t.expect_stale = sw < 16;
        arch_from_model(t);
        t.expect_arch = t.ctx.arch;
        t.expect_arch.code_step  = '0;
        t.expect_arch.next_block = blk_t'(block + 1);
        t.expect_arch.fresh      = 1'b0;
        t.in_flight = 1;

        @(negedge clk);
        disp_valid = 1'b1;
        disp       = d;
        forever begin
          bit ready = disp_ready;
          @(posedge clk);
          if (ready) break;
          @(negedge clk);
        end
        @(negedge clk);
        disp_valid = 1'b0;
        dispatching = 0;
        dispatched++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Write-back and event checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      ev_ready <= urandom(1, 100) <= ev_ready_pct;
      wb_ready <= urandom(1, 100) <= wb_ready_pct;
    end else begin
      ev_ready <= 1'b0;
      wb_ready <= 1'b0;
    end
  end

  function automatic void check_event(event_t got);
    tb_chan t;
    event_t want;
    if (!chans.exists(int'(got.channel))) begin
      $display("ERROR: event for unknown channel %0d", got.channel);
      errors++;
      return;
    end
    t = chans[int'(got.channel)];
    if (t.expect_ev.size() == 0) begin
      $display("ERROR: unexpected event kind %0d ch %0d sidx %0d", got.kind, got.channel, got.sidx);
      errors++;
      return;
    end
    want = t.expect_ev.pop_front();
    total_events++;
    if ($test$plusargs("trace")) $display("ev ch %0d kind %0d sidx %0d", got.channel, got.kind, got.sidx);
    if (got.kind == EV_DUMP) dump_pos_hits[got.sidx[1:0]]++;
    if (got.kind == EV_DUMP && test_name == "levels") level_dumps[int'(got.channel)].push_back(got);
    if (got.kind == EV_TICK) tick_pos_hits[got.sidx[1:0]]++;
    if (got.kind == EV_DUMP && got.sidx[9:0] inside {10'd0, 10'd1023}) edge_hits++;
    if (got !== want) begin
      errors++;
      $display("ERROR: event mismatch ch %0d at cycle %0d", got.channel, cycle);
      $display("  kind   got %0d want %0d   sidx got %0d want %0d", got.kind, want.kind, got.sidx, want.sidx);
      $display("  sess/gen got %0d/%0d want %0d/%0d  tick_num %0d/%0d partial %0d/%0d periods %0d/%0d",
               got.session, got.gen, want.session, want.gen, got.tick_num, want.tick_num,
               got.partial, want.partial, got.periods, want.periods);
      $display("  carr %h/%h want %h/%h rate %h/%h", got.carr_cycles, got.carr_phase,
               want.carr_cycles, want.carr_phase, got.carr_rate, want.carr_rate);
      $display("  frac %h want %h crate %h want %h chip %0d want %0d", got.code_frac, want.code_frac,
               got.code_rate, want.code_rate, got.chip_idx, want.chip_idx);
      $display("  sec %0d,%0d want %0d,%0d integ %0d,%0d want %0d,%0d epoch %0d want %0d",
               got.sec_idx[0], got.sec_idx[1], want.sec_idx[0], want.sec_idx[1],
               got.integ_cnt[0], got.integ_cnt[1], want.integ_cnt[0], want.integ_cnt[1],
               got.epoch_cnt, want.epoch_cnt);
      for (int tap = 0; tap < 6; tap++) begin
        $display("  tap %0d got %0d,%0d want %0d,%0d", tap, got.sums[tap].i, got.sums[tap].q,
                 want.sums[tap].i, want.sums[tap].q);
      end
    end
  endfunction

  function automatic void check_wb(writeback_t got);
    tb_chan t;
    if (!chans.exists(int'(got.channel)) || !chans[int'(got.channel)].in_flight) begin
      $display("ERROR: write-back for channel %0d not in flight", got.channel);
      errors++;
      return;
    end
    t = chans[int'(got.channel)];
    if (t.expect_ev.size() != 0) begin
      $display("ERROR: write-back of ch %0d before %0d of its events", got.channel, t.expect_ev.size());
      errors++;
    end
    if (got.ctx.arch !== t.expect_arch || got.pilot_dumps != 8'(t.expect_dumps)
        || got.stale != t.expect_stale || got.session != t.session) begin
      errors++;
      $display("ERROR: write-back mismatch ch %0d block %0d", got.channel, got.ctx.arch.next_block - 1);
      $display("  carr %h/%h want %h/%h", got.ctx.arch.carr_cycles, got.ctx.arch.carr_phase,
               t.expect_arch.carr_cycles, t.expect_arch.carr_phase);
      $display("  frac %h want %h chip %0d want %0d epoch %0d want %0d", got.ctx.arch.code_frac,
               t.expect_arch.code_frac, got.ctx.arch.chip_idx, t.expect_arch.chip_idx,
               got.ctx.arch.epoch_cnt, t.expect_arch.epoch_cnt);
      $display("  sec %0d,%0d want %0d,%0d integ %0d,%0d want %0d,%0d",
               got.ctx.arch.sec_idx[0], got.ctx.arch.sec_idx[1], t.expect_arch.sec_idx[0],
               t.expect_arch.sec_idx[1], got.ctx.arch.integ_cnt[0], got.ctx.arch.integ_cnt[1],
               t.expect_arch.integ_cnt[0], t.expect_arch.integ_cnt[1]);
      $display("  nts %0d want %0d num %0d want %0d first %0d want %0d", got.ctx.arch.next_tick_sidx,
               t.expect_arch.next_tick_sidx, got.ctx.arch.next_tick_num, t.expect_arch.next_tick_num,
               got.ctx.arch.first_integ, t.expect_arch.first_integ);
      $display("  dumps %0d want %0d stale %0d want %0d", got.pilot_dumps, t.expect_dumps, got.stale,
               t.expect_stale);
    end
    t.ctx = got.ctx;
    t.in_flight = 0;
    t.blocks_left = got.stale ? 0 : t.blocks_left - 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_valid && ev_ready) check_event(ev);
      if (wb_valid && wb_ready) check_wb(wb);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat accounting for back-to-back blocks
  // ---------------------------------------------------------------------------
  int first_fire;
  int last_fire;
  int fires;
  int record_waits;  // clocks the staged record waits on a full event FIFO

  always @(posedge clk) begin
    if (!rst_n) begin
      record_waits <= 0;
    end else if (dut.u_accum.stage_valid_r[0] && !dut.u_accum.fifo_ready) begin
      record_waits <= record_waits + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !dut.fire && fires > 0 && $test$plusargs("trace")) begin
      $display("idle %0d: run %0d state %0d/%0d words %0d cg %b credit %0d gap %0d", cycle,
               dut.run_ptr_r, dut.state_r[0], dut.state_r[1], dut.word_valid, dut.cg_ready,
               dut.credit_r, dut.gap_r);
      $display("   set1 c0 cnt %0d p %0d/%0d s %0d/%0d idx %0d | c1 cnt %0d p %0d/%0d s %0d/%0d idx %0d | req %0d ch %0d",
               dut.u_codegen.g_set[1].g_comp[0].u_comp.cnt_r, dut.u_codegen.g_set[1].g_comp[0].u_comp.prim_cnt_r,
               dut.u_codegen.g_set[1].g_comp[0].u_comp.prim_pend_r, dut.u_codegen.g_set[1].g_comp[0].u_comp.sec_cnt_r,
               dut.u_codegen.g_set[1].g_comp[0].u_comp.sec_pend_r, dut.u_codegen.g_set[1].g_comp[0].u_comp.gen_idx_r,
               dut.u_codegen.g_set[1].g_comp[1].u_comp.cnt_r, dut.u_codegen.g_set[1].g_comp[1].u_comp.prim_cnt_r,
               dut.u_codegen.g_set[1].g_comp[1].u_comp.prim_pend_r, dut.u_codegen.g_set[1].g_comp[1].u_comp.sec_cnt_r,
               dut.u_codegen.g_set[1].g_comp[1].u_comp.sec_pend_r, dut.u_codegen.g_set[1].g_comp[1].u_comp.gen_idx_r,
               dut.u_codegen.req_r, dut.set_r[1].channel);
    end
    if (rst_n && dut.fire) begin
      if (fires == 0) first_fire <= cycle;
      last_fire <= cycle;
      fires     <= fires + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  function automatic bit all_done();
    foreach (chans[ch]) begin
      if (chans[ch].blocks_left > 0 || chans[ch].in_flight || chans[ch].expect_ev.size() > 0) return 0;
    end
    return 1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "nco_swap";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle      = 0;
    dispatching   = 0;
    hold_dispatch = 0;
    resets        = 0;
    errors     = 0;
    fires      = 0;
    dispatched = 0;
    image      = new();
    next_free_word = urandom(0, 512);
    rst_n      = 1'b0;
    disp_valid = 1'b0;
    host_valid = 1'b0;

    // GPS C/A self-check of the model's LFSR form
    for (int prn = 1; prn <= 32; prn++) begin
      bit ca[1023];
      ch_cfg_t cfg;
      chan_model m;
      cfg = '0;
      cfg.code_len = 1023;
      cfg.comp[0].src = SRC_LFSR;
      cfg.comp[0].a_len = 10;
      cfg.comp[0].b_len = 10;
      cfg.comp[0].a_taps = 14'h204;
      cfg.comp[0].b_taps = 14'h3A6;
      cfg.comp[0].a_init = 14'h3FF;
      cfg.comp[0].b_init = 14'(gps_g2_init(prn));
      m = new(0, cfg, image);
      gps_ca(prn, ca);
      for (int j = 0; j < 1023; j++) begin
        if (m.prim[0][j] != ca[j]) begin
          $display("FAIL %s: model LFSR form differs from the C/A code of PRN %0d at chip %0d", test_name, prn, j);
          $fatal(1);
        end
      end
      if (prn == 1 && {ca[0], ca[1], ca[2], ca[3], ca[4], ca[5], ca[6], ca[7], ca[8], ca[9]} != 10'o1440) begin
        $display("FAIL %s: PRN 1 does not start with octal 1440", test_name);
        $fatal(1);
      end
    end

    setup();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_code_memory();
    fork
      dispatcher();
    join_none
    if (test_name == "reset") begin
      fork
        reset_pulses(3);
      join_none
    end
    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);

    if (busy) begin
      $display("ERROR: lane still busy at the end");
      errors++;
    end
    if (test_name == "back2back") begin
      int span;
      span = last_fire - first_fire + 1;
      $display("back2back: %0d beats over %0d clocks", fires, span);
      if (span != fires || fires != 6 * 8 * 256) begin
        $display("ERROR: idle clocks between back-to-back blocks: %0d", span - fires);
        errors++;
      end
    end
    if (test_name == "dump_sweep" || test_name == "epoch_edge") begin
      $display("dump positions %0d %0d %0d %0d, block edges %0d", dump_pos_hits[0], dump_pos_hits[1],
               dump_pos_hits[2], dump_pos_hits[3], edge_hits);
      if (dump_pos_hits[0] == 0 || dump_pos_hits[1] == 0 || dump_pos_hits[2] == 0 || dump_pos_hits[3] == 0) begin
        $display("ERROR: a sample position of the beat saw no dump");
        errors++;
      end
      if (test_name == "epoch_edge" && edge_hits < 4) begin
        $display("ERROR: block-edge dumps missing (%0d)", edge_hits);
        errors++;
      end
    end
    if (test_name == "tick_sweep") begin
      $display("tick positions %0d %0d %0d %0d", tick_pos_hits[0], tick_pos_hits[1], tick_pos_hits[2],
               tick_pos_hits[3]);
      if (tick_pos_hits[0] == 0 || tick_pos_hits[1] == 0 || tick_pos_hits[2] == 0 || tick_pos_hits[3] == 0) begin
        $display("ERROR: a sample position of the beat saw no tick latch");
        errors++;
      end
    end
    if (test_name == "event_stall") begin
      $display("event record waited %0d clocks on a full FIFO", record_waits);
      if (record_waits == 0) begin
        $display("ERROR: the event FIFO never filled behind a staged record");
        errors++;
      end
    end
    if (test_name == "levels") begin
      int nonzero;
      int compared;
      nonzero  = 0;
      compared = 0;
      foreach (level_pairs[n]) begin
        int ch;
        ch = level_pairs[n];
        if (!level_dumps.exists(ch) || !level_dumps.exists(ch + 1)
            || level_dumps[ch].size() != level_dumps[ch + 1].size()) begin
          $display("ERROR: channels %0d and %0d dumped unequal counts %0d, %0d", ch, ch + 1,
                   level_dumps[ch].size(), level_dumps[ch + 1].size());
          errors++;
          continue;
        end
        foreach (level_dumps[ch][d]) begin
          event_t a;
          event_t b;
          a = level_dumps[ch][d];
          b = level_dumps[ch + 1][d];
          for (int tap = 0; tap < 6; tap++) begin
            if (tap == TAP_AUX) continue;
            if (a.sums[tap].i != -b.sums[tap].i || a.sums[tap].q != -b.sums[tap].q) begin
              $display("ERROR: channels %0d/%0d dump %0d tap %0d sums %0d,%0d and %0d,%0d", ch,
                       ch + 1, d, tap, a.sums[tap].i, a.sums[tap].q, b.sums[tap].i,
                       b.sums[tap].q);
              errors++;
            end
          end
          if (a.sums[TAP_P].i != 0 || a.sums[TAP_P].q != 0) nonzero++;
          compared++;
        end
      end
      $display("levels: %0d dump pairs compared, %0d with a nonzero prompt", compared, nonzero);
      if (compared < 20 || 2 * nonzero < compared) begin
        $display("ERROR: too few dumps with a nonzero prompt");
        errors++;
      end
    end
    if (test_name == "reset" && resets != 3) begin
      $display("ERROR: only %0d of 3 resets applied", resets);
      errors++;
    end
    if (total_events == 0) begin
      $display("ERROR: no events checked");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS %s seed %0d: %0d blocks, %0d events, %0d cycles", test_name, seed, dispatched,
               total_events, cycle);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
      $fatal(1);
    end
  end

endmodule
