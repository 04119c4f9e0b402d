// =============================================================================
// tb_lock_model_pkg.sv : lock unit reference model for the unit testbench
// =============================================================================

/* verilator lint_off UNUSEDSIGNAL */  // class fields are read through handles the linter does not follow
/* verilator lint_off DECLFILENAME */  // the model classes live in their package file
package tb_lock_model_pkg;

  import dgn_pkg::*;

  typedef logic signed [135:0] wide_t;

  // ---------------------------------------------------------------------------
  // Logarithm tables from their defining formulas
  // ---------------------------------------------------------------------------
  longint log_table[256];
  longint exp_table[256];

  function automatic void build_tables();
    for (int m = 0; m < 256; m++) begin
      log_table[m] = longint'($floor(65536.0 * $ln(1.0 + (real'(m) + 0.5) / 256.0) / $ln(2.0) + 0.5));
      exp_table[m] = longint'($floor(32768.0 * $pow(2.0, (real'(m) + 0.5) / 256.0) + 0.5));
    end
  endfunction

  function automatic longint lg(input wide_t x);
    int     lead;
    longint index;

    lead = -1;
    for (int b = 0; b < 128; b++) begin
      if (x[b]) lead = b;
    end
    if (lead < 0 || lead > 63) begin
      $fatal(1, "model: LG argument out of range");
    end
    index = 0;
    for (int b = 1; b <= 8; b++) begin
      index = index * 2 + ((lead - b >= 0) ? longint'(x[lead-b]) : 0);
    end
    return longint'(lead) * 65536 + log_table[int'(index)];
  endfunction

  function automatic wide_t ex(input longint y);
    wide_t value;

    value = wide_t'(exp_table[int'((y >> 8) & 255)]) <<< (y >> 16);
    return value >>> 15;
  endfunction

  function automatic longint floor_shift(input longint value, input int shift);
    return value >>> shift;
  endfunction

  function automatic longint abs64(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // M2M4 estimate from the spec's integer formula
  // ---------------------------------------------------------------------------
  function automatic int cn0_estimate(input wide_t s2, input wide_t s4, input int n,
                                      input int periods, input int db);
    wide_t  m2;
    wide_t  m4;
    wide_t  z;
    wide_t  d;
    wide_t  r;
    longint lr;
    longint l;
    wide_t  prod;
    longint value;

    m2 = s2 >>> n;
    m4 = s4 >>> n;
    z  = 2 * m2 * m2 - m4;
    d  = m4 - m2 * m2;
    if (z <= 0) return 0;
    if (d <= 0) return 65535;
    lr    = lg(z) >> 1;
    r     = ex(lr);
    l     = lr + lg(m2 + r) - lg(d) - lg(wide_t'(periods));
    prod  = wide_t'(l) * 197283;
    value = longint'(prod >>> 24) + longint'(db);
    if (value < 0) return 0;
    if (value > 65535) return 65535;
    return int'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Settings as the lock settings table gives them
  // ---------------------------------------------------------------------------
  class lock_settings;
    int threshold;
    int filter;
    int count;
    int fshift;
    int db;
    int avg;
    int shift;
    int mode;
    int bs_count;
    int bs_margin;
    int lol_count;
    int sym_periods;
    bit pair;
    int sec_base;
    int sec_len;
    int sec_len1;
    int integ;
    int data_integ;

    function new(input shadow_t shadow);
      threshold   = int'(shadow[28][14:0]);
      filter      = int'(shadow[28][19:16]);
      count       = int'(shadow[28][23:20]);
      if (count == 0) count = 1;
      fshift      = int'(shadow[28][26:24]);
      db          = int'(shadow[29][15:0]);
      avg         = int'(shadow[29][19:16]);
      if (avg == 0) avg = 1;
      if (avg > 10) avg = 10;
      shift       = int'(shadow[29][28:24]);
      mode        = int'(shadow[30][1:0]);
      if (mode == 3) mode = 0;
      bs_count    = int'(shadow[30][15:8]);
      bs_margin   = int'(shadow[30][23:16]);
      lol_count   = int'(shadow[30][31:24]);
      sym_periods = int'(shadow[31][4:0]);
      pair        = shadow[0][2];
      sec_base    = int'(shadow[10][13:0]);
      sec_len     = int'(shadow[10][26:16]);
      sec_len1    = int'(shadow[11][26:16]);
      integ       = int'(shadow[1][20:16]);
      data_integ  = int'(shadow[1][28:24]);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  class lock_channel;
    int     session;
    bit     have_prev;
    bit     prev_one;
    longint prev_i;
    longint prev_q;
    longint fd;
    longint fp;
    int     pll_count;
    bit     pll_lock;
    int     fll_count;
    bit     fll_lock;
    bit     slip;
    int     pli;
    int     pli_high;
    int     pli_low;
    int     freq_low;
    bit     armed;
    bit     lol;
    bit     pend;
    int     pend_gen;
    int     pend_delta;
    bit     fix;
    longint fix_block;
    int     cn0;
    int     win_count;
    int     win_periods;
    wide_t  s2;
    wide_t  s4;
    int     hist[20];
    bit     bit_sync;
    bit     sec_sync;
    bit     signs[32];
    int     sign_count;
    int     sign_first;
    int     sign_last;
    int     sym_state;  // 0 wait, 1 skip, 2 run
    int     sym_skip;
    int     sym_acc;
    bit [31:0] sym_i;
    bit [31:0] sym_q;
    bit [31:0] sym_count;
    longint sym_sidx;
  endclass

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class lock_model;
    lock_settings cfg[int];
    lock_channel  ch[int];
    bit           code[int];   // secondary chips by bit address in code memory
    int           searches;
    int           lol_events;

    function new();
      build_tables();
      searches = 0;
      lol_events = 0;
    endfunction

    function void code_word(input int address, input logic [63:0] word);
      for (int b = 0; b < 64; b++) code[address * 64 + b] = word[b];
    endfunction

    function void control(input chctl_t c);
      if (c.op == CMD_CONFIGURE) begin
        lock_settings s = new(c.shadow);
        cfg[int'(c.channel)] = s;
      end else if (c.op == CMD_START) begin
        lock_channel st = new();
        st.session = int'(c.session);
        ch[int'(c.channel)] = st;
      end
    endfunction

    // (index + (delta mod length)) mod length for an index below the length,
    // as the unit forms it. A length of zero keeps the correction's low bits.
    function int corrected(input int index, input int delta, input int length,
                           input int rem_bits, input int out_bits);
      int rem = (length == 0) ? (delta & ((1 << rem_bits) - 1)) : delta % length;
      int sum = index + rem;
      if (sum >= length) sum -= length;
      return sum & ((1 << out_bits) - 1);
    endfunction

    // The scheduler applied the channel's pending correction at a dispatch
    function void sync_done(input int channel);
      if (ch.exists(channel)) ch[channel].pend = 0;
    endfunction

    function bit pending(input int channel);
      return ch.exists(channel) && ch[channel].pend;
    endfunction

    function bit chip(input lock_settings s, input int index);
      int address = s.sec_base * 64 + index;
      if (!code.exists(address)) $fatal(1, "model: code chip %0d not loaded", address);
      return code[address];
    endfunction

    // Rotation search over a full window. Returns the number of hits.
    function int search(input lock_settings s, input lock_channel st, output int rotation);
      int hits = 0;
      rotation = 0;
      searches++;
      for (int r = 0; r < s.sec_len; r++) begin
        bit ok = 1;
        bit x_prev;
        for (int j = 0; j < 32; j++) begin
          int t = (st.sign_first + j) % s.sec_len;
          int u = (t + r) % s.sec_len;
          bit x = st.signs[j] ^ chip(s, t) ^ chip(s, u);
          if (j > 0 && u != 0 && x != x_prev) ok = 0;
          x_prev = x;
        end
        if (ok) begin
          hits++;
          rotation = r;
        end
      end
      return hits;
    endfunction

    // One event in. Returns which outputs it makes and their contents.
    function void step(input event_t ev, output bit has_dump, output bit has_tick,
                       output lock_event_t out, output bit has_sym, output rec_t sym);
      lock_settings s;
      lock_channel st;
      lock_state_t lk;
      bit          sync_valid = 0;
      bit          lol_new = 0;
      int          delta = 0;
      bit          match;
      int          c = int'(ev.channel);

      has_dump = (ev.kind == EV_DUMP);
      has_tick = (ev.kind == EV_TICK);
      has_sym  = 0;
      sym      = '0;
      lk       = '0;
      out      = '{ev: ev, lock: '0};

      if (!cfg.exists(c) || !ch.exists(c)) $fatal(1, "model: event for a channel never started");
      s  = cfg[c];
      st = ch[c];
      match = (st.session == int'(ev.session));
      if (!match) return;

      // pilot dump functions
      if (ev.kind == EV_DUMP && !ev.partial) begin
        longint is_ = floor_shift(longint'($signed(ev.sums[TAP_P].i)), s.shift);
        longint qs_ = floor_shift(longint'($signed(ev.sums[TAP_P].q)), s.shift);
        longint nbd;
        longint nbp;
        longint dot = 0;
        longint crs = 0;
        bit     one = (ev.periods == 1);
        int     sidx0 = int'(ev.sec_idx[0]);
        int     t = (sidx0 == 0) ? s.sec_len - 1 : sidx0 - 1;
        bit     g;
        bit     above;
        bit     good = 0;
        bit     had_prev = st.have_prev;
        bit     prev_one = st.prev_one;
        longint prev_i = st.prev_i;

        if (is_ > 32767) is_ = 32767;
        if (is_ < -32768) is_ = -32768;
        if (qs_ > 32767) qs_ = 32767;
        if (qs_ < -32768) qs_ = -32768;
        g   = (is_ < 0);
        nbd = is_ * is_ - qs_ * qs_;
        nbp = is_ * is_ + qs_ * qs_;
        if (st.have_prev) begin
          dot   = st.prev_i * is_ + st.prev_q * qs_;
          crs = st.prev_i * qs_ - st.prev_q * is_;
        end

        // a pending correction lost to an NCO write is carried again
        if (st.pend && int'(ev.gen) != st.pend_gen) begin
          st.pend_gen = int'(ev.gen);
          sync_valid  = 1;
          delta       = st.pend_delta;
        end

        // filters and cycle slip
        if (!st.have_prev) begin
          st.fd = nbd;
          st.fp = nbp;
        end else begin
          st.fd = st.fd + floor_shift(nbd - st.fd, s.filter);
          st.fp = st.fp + floor_shift(nbp - st.fp, s.filter);
          if (st.pll_lock && abs64(crs) > abs64(dot)) st.slip = 1;
        end

        above = (st.fd * 16384 > longint'(s.threshold) * st.fp);
        if (above) st.pll_count = (st.pll_count >= s.count) ? s.count : st.pll_count + 1;
        else st.pll_count = (st.pll_count == 0) ? 0 : st.pll_count - 1;
        if (st.pll_count == s.count) st.pll_lock = 1;
        else if (st.pll_count == 0) st.pll_lock = 0;

        if (st.have_prev) begin
          good = ((abs64(crs) << s.fshift) < abs64(dot));
          if (good) st.fll_count = (st.fll_count >= s.count) ? s.count : st.fll_count + 1;
          else st.fll_count = (st.fll_count == 0) ? 0 : st.fll_count - 1;
          if (st.fll_count == s.count) st.fll_lock = 1;
          else if (st.fll_count == 0) st.fll_lock = 0;
        end

        // runs below the thresholds and loss of lock
        st.pli_high = !above ? 0 : (st.pli_high == 255 ? 255 : st.pli_high + 1);
        st.pli_low = above ? 0 : (st.pli_low == 255 ? 255 : st.pli_low + 1);
        if (st.have_prev) st.freq_low = good ? 0 : (st.freq_low == 255 ? 255 : st.freq_low + 1);
        st.armed = st.armed || (st.pli_high >= s.lol_count);
        lol_new = st.armed && s.lol_count != 0 &&
                  (st.pli_low >= s.lol_count || st.freq_low >= s.lol_count);

        st.have_prev = 1;
        st.prev_one  = one;
        st.prev_i    = is_;
        st.prev_q    = qs_;

        // bit sync
        if (!lol_new && s.mode == 1 && !st.bit_sync && one && had_prev && prev_one &&
            ((prev_i < 0) != g) && t < 20) begin
          bit ok = 1;
          if (st.hist[t] == 255) begin
            for (int b = 0; b < 20; b++) st.hist[b] = st.hist[b] / 2;
          end
          st.hist[t]++;
          if (st.hist[t] < s.bs_count) ok = 0;
          for (int b = 0; b < 20; b++) begin
            if (b != t && st.hist[t] < st.hist[b] + s.bs_margin) ok = 0;
          end
          if (ok) begin
            st.bit_sync   = 1;
            sync_valid    = 1;
            delta         = (s.sec_len - t) % s.sec_len;
            st.pend       = 1;
            st.pend_gen   = int'(ev.gen);
            st.pend_delta = delta;
          end
        end

        // secondary sync
        if (!lol_new && s.mode == 2 && !st.sec_sync) begin
          if (!one) begin
            st.sign_count = 0;
          end else begin
            if (st.sign_count == 0 || t != (st.sign_last + 1) % s.sec_len) begin
              st.signs[0]   = g;
              st.sign_count = 1;
              st.sign_first = t;
            end else begin
              st.signs[st.sign_count] = g;
              st.sign_count++;
            end
            st.sign_last = t;
            if (st.sign_count == 32) begin
              int rotation;
              if (search(s, st, rotation) == 1) begin
                st.sec_sync   = 1;
                sync_valid    = 1;
                delta         = rotation;
                st.pend       = 1;
                st.pend_gen   = int'(ev.gen);
                st.pend_delta = delta;
              end
              st.sign_count = 0;
            end
          end
        end

        // loss of lock clears lock and sync
        if (lol_new) begin
          st.lol        = 1;
          st.pll_count  = 0;
          st.pll_lock   = 0;
          st.fll_count  = 0;
          st.fll_lock   = 0;
          st.pli_high   = 0;
          st.pli_low    = 0;
          st.freq_low   = 0;
          st.armed      = 0;
          st.bit_sync   = 0;
          st.sec_sync   = 0;
          foreach (st.hist[b]) st.hist[b] = 0;
          st.sign_count = 0;
          st.pend       = 0;
          sync_valid    = 0;
          delta         = 0;
          if (s.mode != 0) st.sym_state = 0;
          lol_events++;
        end

        // C/N0 window
        if (st.win_count == 0 || int'(ev.periods) != st.win_periods) begin
          st.s2          = wide_t'(nbp);
          st.s4          = wide_t'(nbp) * wide_t'(nbp);
          st.win_count   = 1;
          st.win_periods = int'(ev.periods);
        end else begin
          st.s2 += wide_t'(nbp);
          st.s4 += wide_t'(nbp) * wide_t'(nbp);
          st.win_count++;
        end
        if (st.win_count == (1 << s.avg)) begin
          st.cn0       = cn0_estimate(st.s2, st.s4, s.avg, st.win_periods, s.db);
          st.win_count = 0;
        end

        // phase-lock indicator
        if (st.fd == 0 || st.fp == 0) begin
          st.pli = 0;
        end else begin
          longint d = lg(wide_t'(st.fp)) - lg(wide_t'(abs64(st.fd)));
          longint y = 14 * 65536 - d;
          longint mag;
          if (d < 0) mag = 16384;
          else if (y < 0) mag = 0;
          else begin
            wide_t e = ex(y);
            mag = (e > 16384) ? 16384 : longint'(e);
          end
          st.pli = (st.fd < 0) ? int'(-mag) : int'(mag);
        end
      end

      // symbol buffer
      if (s.sym_periods != 0 &&
          ((s.pair && ev.kind == EV_DATA_DUMP) || (!s.pair && ev.kind == EV_DUMP))) begin
        sum_t src = s.pair ? ev.sums[TAP_AUX] : ev.sums[TAP_P];
        case (st.sym_state)
          0: begin
            if (s.mode == 0 || (s.pair && (st.bit_sync || st.sec_sync))) begin
              st.sym_state = 2;
              st.sym_acc   = 0;
              st.sym_i     = 0;
              st.sym_q     = 0;
              st.sym_sidx  = longint'(ev.sidx);
            end else if (!s.pair && sync_valid) begin
              int u = (int'(ev.sec_idx[0]) + delta) % s.sec_len;
              st.sym_acc  = 0;
              st.sym_i    = 0;
              st.sym_q    = 0;
              st.sym_sidx = longint'(ev.sidx);
              if (u == 0) st.sym_state = 2;
              else begin
                st.sym_state = 1;
                st.sym_skip  = s.sec_len - u;
              end
            end
          end
          1: begin
            if (!ev.partial) begin
              if (int'(ev.periods) >= st.sym_skip) begin
                st.sym_state = 2;
                st.sym_acc   = 0;
                st.sym_i     = 0;
                st.sym_q     = 0;
                st.sym_sidx  = longint'(ev.sidx);
              end else begin
                st.sym_skip -= int'(ev.periods);
              end
            end
          end
          default: begin
            if (!ev.partial) begin
              st.sym_i   += src.i;
              st.sym_q   += src.q;
              st.sym_acc += int'(ev.periods);
              if (st.sym_acc >= s.sym_periods) begin
                has_sym = 1;
                sym[0]  = {st.sym_count, 5'd0, st.sec_sync, st.bit_sync, s.pair,
                           ev.session, 1'b0, ev.channel, 8'h03};
                sym[1]  = 64'(st.sym_sidx);
                sym[2]  = {st.sym_q, st.sym_i};
                sym[3]  = 64'(st.sym_acc);
                st.sym_count++;
                st.sym_acc  = 0;
                st.sym_i    = 0;
                st.sym_q    = 0;
                st.sym_sidx = longint'(ev.sidx);
              end
            end
          end
        endcase
      end

      // the block of a dump that carried a correction, for its tick latches
      if (ev.kind == EV_DUMP && sync_valid) begin
        st.fix       = 1;
        st.fix_block = (longint'(ev.sidx) - 1) >> 10;
      end
      if (ev.kind == EV_TICK && ((st.fix && (longint'(ev.sidx) >> 10) == st.fix_block) ||
                                 (st.pend && int'(ev.gen) != st.pend_gen))) begin
        int d = st.pend_delta;
        out.ev.sec_idx[0]   = SEC_W'(corrected(int'(ev.sec_idx[0]), d, s.sec_len, 11, SEC_W));
        out.ev.integ_cnt[0] = INTEG_W'(corrected(int'(ev.integ_cnt[0]), d, s.integ, 6, INTEG_W));
        if (s.pair) begin
          out.ev.sec_idx[1]   = SEC_W'(corrected(int'(ev.sec_idx[1]), d, s.sec_len1, 11, SEC_W));
          out.ev.integ_cnt[1] = INTEG_W'(corrected(int'(ev.integ_cnt[1]), d, s.data_integ, 6,
                                                   INTEG_W));
        end
      end

      lk.pair       = s.pair;
      lk.pll_lock   = st.pll_lock;
      lk.fll_lock   = st.fll_lock;
      lk.bit_sync   = st.bit_sync;
      lk.sec_sync   = st.sec_sync;
      lk.cycle_slip = st.slip;
      lk.cn0        = 16'(st.cn0);
      lk.pli        = 16'(st.pli);
      lk.sync_delta = sync_valid ? SEC_W'(delta) : '0;
      lk.sync_valid = sync_valid;
      lk.lol        = st.lol;
      lk.lol_new    = lol_new;
      out.lock      = lk;

      if (ev.kind == EV_TICK) st.slip = 0;
    endfunction
  endclass

endpackage
