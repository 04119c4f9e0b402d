// =============================================================================
// tb_lane_model_pkg.sv : reference model of code generation and correlation
// =============================================================================

/* verilator lint_off DECLFILENAME */  // the model classes live in their package file
/* verilator lint_off UNUSEDSIGNAL */  // class fields are read through handles the linter does not follow
/* verilator lint_off UNDRIVEN */  // class fields are written through handles by the testbench
/* verilator lint_off WIDTHEXPAND */  // model arithmetic mixes int, longint and field widths
/* verilator lint_off WIDTHTRUNC */  // model results are cut to field widths on purpose

package tb_lane_model_pkg;

  import dgn_pkg::*;

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // Streams that carry one constant sample, 4-bit I and Q
  logic [7:0] fixed_sample[int];

  // Deterministic sample of a stream at a stream sample index, 4-bit I and Q
  function automatic logic [7:0] sample_at(input int stream, input longint unsigned sidx);
    longint unsigned x;
    if (fixed_sample.exists(stream)) return fixed_sample[stream];
    x = sidx * 64'h9E3779B97F4A7C15 + 64'(stream) * 64'hC2B2AE3D27D4EB4F + 64'h165667B19E3779F9;
    x = x ^ (x >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    return x[7:0];
  endfunction

  function automatic ring_word_t ring_word(input int stream, input longint unsigned block,
                                           input int word);
    ring_word_t w;
    for (int j = 0; j < WORD_SAMPLES; j++) begin
      w[j] = sample_at(stream, block * 1024 + longint'(word) * 64 + longint'(j));
    end
    return w;
  endfunction

  // Phase table of the specification, written out
  function automatic int table_c(input int k);
    int t[8] = '{2, 1, -1, -2, -2, -1, 1, 2};
    return t[k];
  endfunction

  function automatic int table_s(input int k);
    int t[8] = '{1, 2, 2, 1, -1, -2, -2, -1};
    return t[k];
  endfunction

  // ---------------------------------------------------------------------------
  // Fibonacci register of the specification, one stage per array element
  // ---------------------------------------------------------------------------
  class fib_reg;
    int n;
    bit tap[15];
    bit r[16];   // r[1]..r[n]

    function new(int stages, int taps_mask, int state);
      n = stages;
      for (int k = 1; k <= 14; k++) tap[k] = bit'((taps_mask >> (k - 1)) & 1);
      set_state(state);
    endfunction

    function void set_state(int state);
      for (int k = 1; k <= 15; k++) r[k] = bit'((state >> (k - 1)) & 1);
    endfunction

    function int get_state();
      int s = 0;
      for (int k = 1; k <= n; k++) s |= int'(r[k]) << (k - 1);
      return s;
    endfunction

    function bit out();
      return r[n];
    endfunction

    function void step();
      bit f = 0;
      for (int k = 1; k <= n; k++) if (tap[k]) f ^= r[k];
      for (int k = n; k >= 2; k--) r[k] = r[k-1];
      r[1] = f;
    endfunction
  endclass

  // GPS C/A code from the standard G1/G2 phase-selector form
  function automatic void gps_ca(input int prn, output bit chips[1023]);
    int sel[32][2] = '{'{2, 6}, '{3, 7}, '{4, 8}, '{5, 9}, '{1, 9}, '{2, 10}, '{1, 8}, '{2, 9},
                       '{3, 10}, '{2, 3}, '{3, 4}, '{5, 6}, '{6, 7}, '{7, 8}, '{8, 9}, '{9, 10},
                       '{1, 4}, '{2, 5}, '{3, 6}, '{4, 7}, '{5, 8}, '{6, 9}, '{1, 3}, '{4, 6},
                       '{5, 7}, '{6, 8}, '{7, 9}, '{8, 10}, '{1, 6}, '{2, 7}, '{3, 8}, '{4, 9}};
    bit g1[11];
    bit g2[11];
    for (int k = 1; k <= 10; k++) begin
      g1[k] = 1;
      g2[k] = 1;
    end
    for (int j = 0; j < 1023; j++) begin
      bit f1;
      bit f2;
      chips[j] = g1[10] ^ g2[sel[prn-1][0]] ^ g2[sel[prn-1][1]];
      f1 = g1[3] ^ g1[10];
      f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int k = 10; k >= 2; k--) begin
        g1[k] = g1[k-1];
        g2[k] = g2[k-1];
      end
      g1[1] = f1;
      g2[1] = f2;
    end
  endfunction

  // B start state of a Fibonacci G2 whose output is the delayed G2 of a PRN
  function automatic int gps_g2_init(input int prn);
    int sel[32][2] = '{'{2, 6}, '{3, 7}, '{4, 8}, '{5, 9}, '{1, 9}, '{2, 10}, '{1, 8}, '{2, 9},
                       '{3, 10}, '{2, 3}, '{3, 4}, '{5, 6}, '{6, 7}, '{7, 8}, '{8, 9}, '{9, 10},
                       '{1, 4}, '{2, 5}, '{3, 6}, '{4, 7}, '{5, 8}, '{6, 9}, '{1, 3}, '{4, 6},
                       '{5, 7}, '{6, 8}, '{7, 9}, '{8, 10}, '{1, 6}, '{2, 7}, '{3, 8}, '{4, 9}};
    bit g2[11];
    bit seq[10];
    int state = 0;
    for (int k = 1; k <= 10; k++) g2[k] = 1;
    for (int j = 0; j < 10; j++) begin
      bit f2;
      seq[j] = g2[sel[prn-1][0]] ^ g2[sel[prn-1][1]];
      f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int k = 10; k >= 2; k--) g2[k] = g2[k-1];
      g2[1] = f2;
    end
    // output r[10] first, so r[k] holds chip 10-k
    for (int k = 1; k <= 10; k++) state |= int'(seq[10-k]) << (k - 1);
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Code memory image
  // ---------------------------------------------------------------------------
  class code_image;
    logic [63:0] word[int];

    function bit get(int addr, int b);
      if (!word.exists(addr)) $fatal(1, "model: code memory word %0d read but never written", addr);
      return word[addr][b];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One channel
  // ---------------------------------------------------------------------------
  class chan_model;
    int          ch;
    ch_cfg_t     cfg;
    code_image   mem;
    int          code_len;
    bit          prim[2][];

    // NCO and counters for the next sample
    longint unsigned carr;      // {cycles, phase}
    int unsigned rate;
    int unsigned frac;
    int unsigned code_rate;
    int unsigned code_step;
    int          chip;
    int          sec[2];
    int          integ[2];
    int unsigned epoch;
    bit          first[2];
    int          periods[2];
    int          sums[6][2];    // [tap][0]=I, [1]=Q
    int          noise;
    longint unsigned nts;
    int          tick_num;
    longint unsigned tick_step;

    // results of the last block
    event_t      events[$];
    int          pilot_dumps;

    function new(int channel, ch_cfg_t c, code_image image);
      ch       = channel;
      cfg      = c;
      mem      = image;
      code_len = int'(c.code_len);
      for (int k = 0; k < 2; k++) begin
        prim[k] = new[code_len];
        build_primary(k);
      end
    endfunction

    function void build_primary(int k);
      comp_cfg_t cc = cfg.comp[k];
      if (cc.src == SRC_MEMORY) begin
        for (int j = 0; j < code_len; j++) begin
          prim[k][j] = mem.get(int'(cc.mem_base) + j / 64, j % 64);
        end
      end else if (cc.a_len != 0 && cc.b_len != 0) begin
        fib_reg a = new(int'(cc.a_len), int'(cc.a_taps), int'(cc.a_init));
        fib_reg b = new(int'(cc.b_len), int'(cc.b_taps), int'(cc.b_init));
        for (int j = 0; j < code_len; j++) begin
          prim[k][j] = a.out() ^ b.out();
          a.step();
          b.step();
        end
      end
    endfunction

    // {A, B} LFSR states after j steps from the period start
    function logic [27:0] lfsr_state_at(int k, int j);
      comp_cfg_t cc = cfg.comp[k];
      fib_reg a;
      fib_reg b;
      if (cc.src == SRC_MEMORY || cc.a_len == 0 || cc.b_len == 0) return '0;
      a = new(int'(cc.a_len), int'(cc.a_taps), int'(cc.a_init));
      b = new(int'(cc.b_len), int'(cc.b_taps), int'(cc.b_init));
      for (int s = 0; s < j; s++) begin
        a.step();
        b.step();
      end
      return {14'(a.get_state()), 14'(b.get_state())};
    endfunction

    function bit sec_chip(int k, int t);
      return mem.get(int'(cfg.comp[k].sec_base) + t / 64, t % 64);
    endfunction

    function int sec_len(int k);
      return int'(cfg.comp[k].sec_len);
    endfunction

    // Chip of component k at prompt chip + offset chips
    function bit chip_at(int k, int offset);
      int idx = chip + offset;
      int t = sec[k];
      if (idx < 0) begin
        idx += code_len;
        t = (t + sec_len(k) - 1) % sec_len(k);
      end else if (idx >= code_len) begin
        idx -= code_len;
        t = (t + 1) % sec_len(k);
      end
      return prim[k][idx] ^ sec_chip(k, t);
    endfunction

    // Subcarrier value at chip fraction u
    function int subcarrier(longint unsigned u);
      longint unsigned ku;
      int q;
      if (!cfg.boc_en) return 1;
      ku = longint'(cfg.boc_ratio) * u;
      if (!cfg.boc_cos) return ((ku >> 32) % 2 == 0) ? 1 : -1;
      q = int'(((2 * ku) >> 32) % 4);
      return (q == 0 || q == 3) ? 1 : -1;
    endfunction

    function int replica(int tap);
      longint signed   g;
      longint signed   fl;
      longint unsigned u;
      int              off;
      bit              c;
      case (tap)
        TAP_VE:  off = int'(cfg.spacing2);
        TAP_E:   off = int'(cfg.spacing1);
        TAP_L:   off = -int'(cfg.spacing1);
        TAP_VL:  off = -int'(cfg.spacing2);
        default: off = 0;
      endcase
      g  = longint'(frac) + longint'(off) * 64'sd4194304;
      fl = g >>> 32;
      u  = longint'(g) & 64'hFFFF_FFFF;
      if (tap == TAP_AUX) begin
        if (cfg.pair) c = chip_at(1, 0);
        else c = chip_at(0, 0) ^ bit'((noise >> 14) & 1);
      end else begin
        c = chip_at(0, int'(fl));
      end
      return (c ? -1 : 1) * subcarrier(u);
    endfunction

    function event_t snapshot(ev_kind_e kind, longint unsigned sidx);
      event_t e;
      e             = '0;
      e.kind        = kind;
      e.channel     = ch_t'(ch);
      e.sidx        = sidx_t'(sidx);
      e.carr_phase  = carr[31:0];
      e.carr_cycles = carr[63:32];
      e.carr_rate   = rate;
      e.code_frac   = frac;
      e.code_rate   = code_rate + 32'(signed'(code_step) >>> 10);
      e.chip_idx    = CHIP_W'(chip);
      for (int k = 0; k < 2; k++) begin
        e.sec_idx[k]   = SEC_W'(sec[k]);
        e.integ_cnt[k] = INTEG_W'(integ[k]);
      end
      e.epoch_cnt   = epoch;
      return e;
    endfunction

    function void close_pilot(longint unsigned sidx, session_t session, gen_t gen, bit keep);
      event_t e = snapshot(EV_DUMP, sidx);
      e.session = session;
      e.gen     = gen;
      e.partial = first[0];
      e.periods = INTEG_W'(periods[0]);
      for (int tap = 0; tap < 6; tap++) begin
        if (tap == TAP_AUX && cfg.pair) continue;
        e.sums[tap].i = sums[tap][0];
        e.sums[tap].q = sums[tap][1];
        sums[tap][0] = 0;
        sums[tap][1] = 0;
      end
      first[0]   = 0;
      periods[0] = 0;
      if (keep) begin
        events.push_back(e);
        pilot_dumps++;
      end
    endfunction

    function void close_data(longint unsigned sidx, session_t session, gen_t gen, bit keep);
      event_t e = snapshot(EV_DATA_DUMP, sidx);
      e.session = session;
      e.gen     = gen;
      e.partial = first[1];
      e.periods = INTEG_W'(periods[1]);
      e.sums[TAP_AUX].i = sums[TAP_AUX][0];
      e.sums[TAP_AUX].q = sums[TAP_AUX][1];
      sums[TAP_AUX][0] = 0;
      sums[TAP_AUX][1] = 0;
      first[1]   = 0;
      periods[1] = 0;
      if (keep) events.push_back(e);
    endfunction

    // One block, sample by sample. stale_word = first discarded word, or 16.
    function void run_block(longint unsigned block, session_t session, gen_t gen,
                            int stale_word);
      int unsigned ceff = code_rate + 32'(signed'(code_step) >>> 10);
      longint unsigned stale_sidx = block * 1024 + longint'(stale_word) * 64;
      events.delete();
      pilot_dumps = 0;
      for (int n = 0; n < 1024; n++) begin
        longint unsigned sidx = block * 1024 + longint'(n);
        logic [7:0] raw = sample_at(int'(cfg.stream), sidx);
        // levels 2y + 1 in half LSBs
        int si = 2 * int'(signed'(raw[7:4])) + 1;
        int sq = 2 * int'(signed'(raw[3:0])) + 1;
        int k = int'(carr[31:29]);
        int iw = si * table_c(k) + sq * table_s(k);
        int qw = sq * table_c(k) - si * table_s(k);
        longint unsigned fsum;

        // tick latch at this sample
        if (sidx == nts) begin
          event_t e = snapshot(EV_TICK, sidx);
          e.session  = session;
          e.gen      = gen;
          e.code_rate = ceff;
          e.tick_num = 16'(tick_num);
          if (sidx < stale_sidx) events.push_back(e);
          nts += tick_step;
          tick_num = (tick_num + 1) & 16'hFFFF;
        end

        // correlate
        for (int tap = 0; tap < 6; tap++) begin
          int rep = replica(tap);
          sums[tap][0] += iw * rep;
          sums[tap][1] += qw * rep;
        end

        // step to the next sample
        carr += longint'(signed'(rate));
        fsum = longint'(frac) + longint'(ceff);
        frac = fsum[31:0];
        if (fsum[32]) begin
          noise = ((noise << 1) | (((noise >> 13) ^ (noise >> 14)) & 1)) & 16'h7FFF;
          chip++;
          if (chip == code_len) begin
            bit keep = sidx < stale_sidx;
            bit close0;
            bit close1;
            chip = 0;
            epoch++;
            close0 = integ[0] + 1 == int'(cfg.integ);
            close1 = cfg.pair && integ[1] + 1 == int'(cfg.data_integ);
            sec[0] = (sec[0] + 1) % sec_len(0);
            integ[0] = close0 ? 0 : integ[0] + 1;
            periods[0]++;
            if (cfg.pair) begin
              sec[1] = (sec[1] + 1) % sec_len(1);
              integ[1] = close1 ? 0 : integ[1] + 1;
              periods[1]++;
            end
            if (close0) close_pilot(sidx + 1, session, gen, keep);
            if (close1) close_data(sidx + 1, session, gen, keep);
          end
        end
      end
      code_step = 0;
    endfunction
  endclass

endpackage
