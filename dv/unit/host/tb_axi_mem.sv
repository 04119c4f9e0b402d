// =============================================================================
// tb_axi_mem.sv : host memory model for the record writer
// =============================================================================

module tb_axi_mem (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_awvalid,
    output logic        o_awready,
    input  logic [3:0]  i_awid,
    input  logic [39:0] i_awaddr,
    input  logic [7:0]  i_awlen,
    input  logic [2:0]  i_awsize,
    input  logic [1:0]  i_awburst,
    input  logic [3:0]  i_awcache,
    input  logic [2:0]  i_awprot,
    input  logic        i_wvalid,
    output logic        o_wready,
    input  logic [63:0] i_wdata,
    input  logic [7:0]  i_wstrb,
    input  logic        i_wlast,
    output logic        o_bvalid,
    input  logic        i_bready,
    output logic [3:0]  o_bid,
    output logic [1:0]  o_bresp
);

  // ---------------------------------------------------------------------------
  // Settings, changed by the testbench between phases
  // ---------------------------------------------------------------------------
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct  = 100;
  int unsigned b_delay_min  = 0;
  int unsigned b_delay_max  = 0;
  int unsigned b_valid_pct  = 100;
  bit          aw_toggle    = 1'b0;  // ready on odd clocks instead of by percentage
  bit          w_toggle     = 1'b0;  // ready on even clocks
  bit          b_toggle     = 1'b0;  // a response offered on odd clocks only
  logic [1:0]  error_map[logic [39:0]];  // response for a burst at this address

  // ---------------------------------------------------------------------------
  // Log of completed bursts, in AW order
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0]       addr;
    int unsigned       beats;
    logic [7:0][63:0]  data;
    longint unsigned   aw_cycle;
    longint unsigned   b_cycle;
    logic [1:0]        resp;
  } burst_log_t;

  burst_log_t      log_q[$];
  logic [63:0]     mem[logic [36:0]];
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     outstanding;
  int unsigned     max_outstanding;

  typedef struct {
    logic [39:0]     addr;
    logic [7:0]      len;
    longint unsigned cycle;
  } aw_t;

  typedef struct {
    logic [7:0][63:0] data;
    int unsigned      beats;
  } w_t;

  typedef struct {
    int unsigned     index;
    longint unsigned due;
  } b_t;

  aw_t              aw_q[$];
  w_t               w_q[$];
  b_t               b_q[$];
  logic [7:0][63:0] w_cur;
  int unsigned      w_beats;
  logic             b_active;
  logic             b_taken;
  int unsigned      b_index;

  // Hooks for the testbench
  function automatic void clear_log();
    log_q.delete();
  endfunction

  function automatic void flush();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    w_beats     = 0;
    b_active    = 1'b0;
    b_taken     = 1'b0;
    outstanding = 0;
  endfunction

  function automatic int unsigned pending();
    return aw_q.size() + w_q.size() + b_q.size() + (b_active ? 1 : 0) + (w_beats != 0 ? 1 : 0);
  endfunction

  function automatic void report(string msg);
    errors++;
    $display("[%0d] MEM ERROR: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Pairing of address and data bursts
  // ---------------------------------------------------------------------------
  function automatic void pair();
    while (aw_q.size() != 0 && w_q.size() != 0) begin
      aw_t        aw;
      w_t         w;
      burst_log_t entry;
      b_t         b;
      aw = aw_q.pop_front();
      w  = w_q.pop_front();
      if (w.beats != int'(aw.len) + 1) begin
        report($sformatf("burst at %h has %0d beats for awlen %0d", aw.addr, w.beats, aw.len));
      end
      for (int beat = 0; beat < int'(w.beats) && beat < 8; beat++) begin
        mem[37'((aw.addr >> 3) + 40'(beat))] = w.data[beat];
      end
      entry.addr     = aw.addr;
      entry.beats    = w.beats;
      entry.data     = w.data;
      entry.aw_cycle = aw.cycle;
      entry.b_cycle  = 0;
      entry.resp     = error_map.exists(aw.addr) ? error_map[aw.addr] : 2'b00;
      log_q.push_back(entry);
      b.index = log_q.size() - 1;
      b.due   = cycle + longint'($urandom_range(b_delay_max, b_delay_min));
      b_q.push_back(b);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channel behaviour, driven at the falling edge
  // ---------------------------------------------------------------------------
  initial begin
    o_awready       = 1'b0;
    o_wready        = 1'b0;
    o_bvalid        = 1'b0;
    o_bid           = 4'd0;
    o_bresp         = 2'b00;
    cycle           = 0;
    errors          = 0;
    w_beats         = 0;
    b_active        = 1'b0;
    outstanding     = 0;
    max_outstanding = 0;
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      o_awready = 1'b0;
      o_wready  = 1'b0;
      o_bvalid  = 1'b0;
      b_taken   = 1'b0;
      flush();
    end else begin
      // A response taken at the last rising edge leaves the channel
      if (b_taken) begin
        void'(b_q.pop_front());
        b_active = 1'b0;
        o_bvalid = 1'b0;
        b_taken  = 1'b0;
        outstanding--;
      end

      o_awready = aw_toggle ? cycle[0] : ($urandom_range(99, 0) < aw_ready_pct);
      o_wready  = w_toggle ? !cycle[0] : ($urandom_range(99, 0) < w_ready_pct);
      if (!b_active && b_q.size() != 0 && b_q[0].due <= cycle
          && (b_toggle ? cycle[0] : ($urandom_range(99, 0) < b_valid_pct))) begin
        b_active = 1'b1;
        b_index  = b_q[0].index;
        o_bvalid = 1'b1;
        o_bresp  = log_q[b_index].resp;
        o_bid    = 4'(b_index);
      end
      #1;

      // Address
      if (i_awvalid && o_awready) begin
        aw_t aw;
        if (i_awid != 4'd0) report("awid not zero");
        if (i_awsize != 3'd3) report("awsize not eight bytes");
        if (i_awburst != 2'b01) report("awburst not INCR");
        if (i_awcache != 4'b0011) report("awcache not 0011");
        if (i_awprot != 3'b000) report("awprot not zero");
        if (i_awaddr[2:0] != 3'd0) report("awaddr not eight-byte aligned");
        if (i_awlen != 8'd7 && i_awlen != 8'd0) report("awlen neither 7 nor 0");
        if (i_awlen == 8'd7 && i_awaddr[5:0] != 6'd0) report("record not 64-byte aligned");
        aw.addr  = i_awaddr;
        aw.len   = i_awlen;
        aw.cycle = cycle;
        aw_q.push_back(aw);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > 8) report("more than eight bursts outstanding");
      end

      // Data
      if (i_wvalid && o_wready) begin
        w_t w;
        if (i_wstrb != 8'hFF) report("wstrb not all ones");
        if (w_beats < 8) w_cur[w_beats] = i_wdata;
        w_beats++;
        if (w_beats > 8) report("burst longer than eight beats");
        if (i_wlast) begin
          w.data  = w_cur;
          w.beats = w_beats;
          w_q.push_back(w);
          w_beats = 0;
        end
      end
      pair();

      // Response
      if (b_active && i_bready) begin
        log_q[b_index].b_cycle = cycle;
        b_taken = 1'b1;
      end
    end
  end

endmodule
