// =============================================================================
// tb_host.sv : host interface unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_host;

  import dgn_pkg::*;
  import dgn_reg_pkg::*;

  parameter int CHANNELS    = 64;
  parameter int STREAMS     = 4;
  parameter int SAMPLE_BITS = 4;
  parameter int FFT_MAX     = 8192;

  localparam int     WATCHDOG_CYCLES = 400000;
  localparam int     CM_LATENCY      = 3;
  localparam int     RINGS           = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset, bookkeeping
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  int unsigned     errors;
  string           test_name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  dgn_tb_watchdog #(
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .i_clk(clk)
  );

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void check32(string what, logic [31:0] got, logic [31:0] exp);
    if (got !== exp) fail($sformatf("%s: got %h expected %h", what, got, exp));
  endfunction

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------
  logic                      axil_awvalid;
  logic                      axil_awready;
  logic [19:0]               axil_awaddr;
  logic                      axil_wvalid;
  logic                      axil_wready;
  logic [31:0]               axil_wdata;
  logic [3:0]                axil_wstrb;
  logic                      axil_bvalid;
  logic                      axil_bready;
  logic [1:0]                axil_bresp;
  logic                      axil_arvalid;
  logic                      axil_arready;
  logic [19:0]               axil_araddr;
  logic                      axil_rvalid;
  logic                      axil_rready;
  logic [31:0]               axil_rdata;
  logic [1:0]                axil_rresp;

  logic                      axi_awvalid;
  logic                      axi_awready;
  logic [3:0]                axi_awid;
  logic [39:0]               axi_awaddr;
  logic [7:0]                axi_awlen;
  logic [2:0]                axi_awsize;
  logic [1:0]                axi_awburst;
  logic [3:0]                axi_awcache;
  logic [2:0]                axi_awprot;
  logic                      axi_wvalid;
  logic                      axi_wready;
  logic [63:0]               axi_wdata;
  logic [7:0]                axi_wstrb;
  logic                      axi_wlast;
  logic                      axi_bvalid;
  logic                      axi_bready;
  logic [3:0]                axi_bid;
  logic [1:0]                axi_bresp;
  logic                      irq;

  logic                      acq_reg_valid;
  logic                      acq_reg_write;
  logic [11:0]               acq_reg_addr;
  logic [31:0]               acq_reg_wdata;
  logic [3:0]                acq_reg_wstrb;
  logic [31:0]               acq_reg_rdata;
  logic [1:0]                acq_reg_resp;
  logic                      source;
  logic                      backpressure;
  stream_cfg_t [STREAMS-1:0] stream_cfg;
  blank_cfg_t [STREAMS-1:0]  blank_cfg;
  hist_cfg_t [STREAMS-1:0]   hist_cfg;
  tick_cfg_t                 tick_cfg;
  pps_cfg_t                  pps_cfg;
  logic [STREAMS-1:0][31:0]  blank_count;
  hist_t [STREAMS-1:0]       hist;
  logic [STREAMS-1:0]        hist_done;
  sidx_t                     pps_index;
  logic [15:0]               pps_count;
  logic                      pps_issued;
  logic                      pps_missed;
  logic                      lol_event;
  logic                      acq_irq_event;
  logic                      acq_rec_valid;
  logic                      acq_rec_ready;
  rec_t                      acq_rec;
  logic                      acq_rec_cancel;
  sidx_t                     index;
  sidx_t                     offset;
  logic                      offset_valid;
  logic [STREAMS-1:0]        gap_pulse;
  logic [STREAMS-1:0]        stream_running;
  sidx_t [STREAMS-1:0]       stream_start_index;
  blk_t [STREAMS-1:0]        wblock;
  logic                      cmd_valid;
  logic                      cmd_ready;
  cmd_t                      cmd;
  logic                      cmd_refused;
  logic                      rb_valid;
  ch_t                       rb_channel;
  logic [15:0][31:0]         rb_words;
  ch_status_t [CHANNELS-1:0] ch_status;
  logic [CHANNELS-1:0]       overrun_pulse;
  logic [47:0]               util_busy;
  logic [47:0]               util_elapsed;
  logic                      util_clear;
  sidx_t                     marked_index;
  logic [15:0]               marked_num;
  logic                      irq_overrun;
  logic                      irq_readback;
  logic [2:0]                src_valid;
  logic [2:0]                src_ready;
  rec_t [2:0]                src_rec;
  logic                      cm_valid;
  logic                      cm_ready;
  logic                      cm_we;
  logic [CODEMEM_AW-1:0]     cm_addr;
  logic [63:0]               cm_wdata;
  logic                      cm_rvalid;
  logic [63:0]               cm_rdata;

  dgn_host #(
      .CHANNELS   (CHANNELS),
      .STREAMS    (STREAMS),
      .SAMPLE_BITS(SAMPLE_BITS),
      .FFT_MAX    (FFT_MAX)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_axil_awvalid      (axil_awvalid),
      .o_axil_awready      (axil_awready),
      .i_axil_awaddr       (axil_awaddr),
      .i_axil_wvalid       (axil_wvalid),
      .o_axil_wready       (axil_wready),
      .i_axil_wdata        (axil_wdata),
      .i_axil_wstrb        (axil_wstrb),
      .o_axil_bvalid       (axil_bvalid),
      .i_axil_bready       (axil_bready),
      .o_axil_bresp        (axil_bresp),
      .i_axil_arvalid      (axil_arvalid),
      .o_axil_arready      (axil_arready),
      .i_axil_araddr       (axil_araddr),
      .o_axil_rvalid       (axil_rvalid),
      .i_axil_rready       (axil_rready),
      .o_axil_rdata        (axil_rdata),
      .o_axil_rresp        (axil_rresp),
      .o_axi_awvalid       (axi_awvalid),
      .i_axi_awready       (axi_awready),
      .o_axi_awid          (axi_awid),
      .o_axi_awaddr        (axi_awaddr),
      .o_axi_awlen         (axi_awlen),
      .o_axi_awsize        (axi_awsize),
      .o_axi_awburst       (axi_awburst),
      .o_axi_awcache       (axi_awcache),
      .o_axi_awprot        (axi_awprot),
      .o_axi_wvalid        (axi_wvalid),
      .i_axi_wready        (axi_wready),
      .o_axi_wdata         (axi_wdata),
      .o_axi_wstrb         (axi_wstrb),
      .o_axi_wlast         (axi_wlast),
      .i_axi_bvalid        (axi_bvalid),
      .o_axi_bready        (axi_bready),
      .i_axi_bid           (axi_bid),
      .i_axi_bresp         (axi_bresp),
      .o_irq               (irq),
      .o_acq_reg_valid     (acq_reg_valid),
      .o_acq_reg_write     (acq_reg_write),
      .o_acq_reg_addr      (acq_reg_addr),
      .o_acq_reg_wdata     (acq_reg_wdata),
      .o_acq_reg_wstrb     (acq_reg_wstrb),
      .i_acq_reg_rdata     (acq_reg_rdata),
      .i_acq_reg_resp      (acq_reg_resp),
      .o_source            (source),
      .o_backpressure      (backpressure),
      .o_stream_cfg        (stream_cfg),
      .o_blank_cfg         (blank_cfg),
      .o_hist_cfg          (hist_cfg),
      .o_tick_cfg          (tick_cfg),
      .o_pps_cfg           (pps_cfg),
      .i_index             (index),
      .i_offset            (offset),
      .i_offset_valid      (offset_valid),
      .i_gap_pulse         (gap_pulse),
      .i_stream_running    (stream_running),
      .i_stream_start_index(stream_start_index),
      .i_wblock            (wblock),
      .i_blank_count       (blank_count),
      .i_hist              (hist),
      .i_hist_done         (hist_done),
      .i_pps_index         (pps_index),
      .i_pps_count         (pps_count),
      .i_pps_issued        (pps_issued),
      .i_pps_missed        (pps_missed),
      .o_cmd_valid         (cmd_valid),
      .i_cmd_ready         (cmd_ready),
      .o_cmd               (cmd),
      .i_cmd_refused       (cmd_refused),
      .i_rb_valid          (rb_valid),
      .i_rb_channel        (rb_channel),
      .i_rb_words          (rb_words),
      .i_ch_status         (ch_status),
      .i_overrun_pulse     (overrun_pulse),
      .i_ch_lol            ('0),
      .i_util_busy         (util_busy),
      .i_util_elapsed      (util_elapsed),
      .o_util_clear        (util_clear),
      .i_marked_index      (marked_index),
      .i_marked_num        (marked_num),
      .i_irq_overrun       (irq_overrun),
      .i_irq_readback      (irq_readback),
      .i_lol_event         (lol_event),
      .i_tb_rec_valid      (src_valid[0]),
      .o_tb_rec_ready      (src_ready[0]),
      .i_tb_rec            (src_rec[0]),
      .i_err_rec_valid     (src_valid[1]),
      .o_err_rec_ready     (src_ready[1]),
      .i_err_rec           (src_rec[1]),
      .i_sym_rec_valid     (src_valid[2]),
      .o_sym_rec_ready     (src_ready[2]),
      .i_sym_rec           (src_rec[2]),
      .i_acq_rec_valid     (acq_rec_valid),
      .o_acq_rec_ready     (acq_rec_ready),
      .i_acq_rec           (acq_rec),
      .i_acq_rec_cancel    (acq_rec_cancel),
      .i_acq_irq_event     (acq_irq_event),
      .o_cm_valid          (cm_valid),
      .i_cm_ready          (cm_ready),
      .o_cm_we             (cm_we),
      .o_cm_addr           (cm_addr),
      .o_cm_wdata          (cm_wdata),
      .i_cm_rvalid         (cm_rvalid),
      .i_cm_rdata          (cm_rdata)
  );

  tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awcache(axi_awcache),
      .i_awprot (axi_awprot),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp)
  );

  // ---------------------------------------------------------------------------
  // Write-backs outstanding per ring
  // ---------------------------------------------------------------------------
  // A single-beat burst is a PI write-back, and at most one per ring, so one
  // per address, may be outstanding. Responses return in burst order on ID 0.
  logic [39:0] burst_addr_q[$];
  logic [ 7:0] burst_len_q [$];
  int          wb_open     [logic [39:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_addr_q.delete();
      burst_len_q.delete();
      wb_open.delete();
    end else begin
      if (axi_bvalid && axi_bready && burst_addr_q.size() != 0) begin
        if (burst_len_q[0] == 8'd0) wb_open[burst_addr_q[0]]--;
        void'(burst_addr_q.pop_front());
        void'(burst_len_q.pop_front());
      end
      if (axi_awvalid && axi_awready) begin
        if (axi_awlen == 8'd0) begin
          if (wb_open.exists(axi_awaddr) && wb_open[axi_awaddr] > 0) begin
            fail($sformatf("second write-back to %h while one is outstanding", axi_awaddr));
          end
          wb_open[axi_awaddr] = (wb_open.exists(axi_awaddr) ? wb_open[axi_awaddr] : 0) + 1;
        end
        burst_addr_q.push_back(axi_awaddr);
        burst_len_q.push_back(axi_awlen);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4 handshake counts and valid hold
  // ---------------------------------------------------------------------------
  int unsigned aw_count;
  int unsigned w_count;
  logic        aw_wait_r;
  logic        w_wait_r;
  logic [39:0] aw_addr_held_r;
  logic [ 7:0] aw_len_held_r;
  logic [63:0] w_data_held_r;
  logic        w_last_held_r;

  initial begin
    aw_count = 0;
    w_count  = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else begin
      if (aw_wait_r && (!axi_awvalid || axi_awaddr !== aw_addr_held_r
                        || axi_awlen !== aw_len_held_r)) begin
        fail("AWVALID dropped or AW changed before AWREADY");
      end
      if (w_wait_r && (!axi_wvalid || axi_wdata !== w_data_held_r || axi_wlast !== w_last_held_r)) begin
        fail("WVALID dropped or W changed before WREADY");
      end
      aw_wait_r      <= axi_awvalid && !axi_awready;
      w_wait_r       <= axi_wvalid && !axi_wready;
      aw_addr_held_r <= axi_awaddr;
      aw_len_held_r  <= axi_awlen;
      w_data_held_r  <= axi_wdata;
      w_last_held_r  <= axi_wlast;
      if (axi_awvalid && axi_awready) aw_count++;
      if (axi_wvalid && axi_wready) w_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain monitor of ring 0
  // ---------------------------------------------------------------------------
  // Every value is taken before the rising edge, so a response taken at edge
  // c shows IDLE first at edge c + 2.
  logic            drain_idle;
  logic            drain_idle_r;
  bit              drain_owned_q[$];
  longint unsigned drain_last_b;
  longint unsigned drain_last_aw;
  longint unsigned drain_rise;
  int unsigned     drain_rises;
  int unsigned     drain_falls;

  assign drain_idle = u_dut.u_dma.g_ring[0].u_ring.o_status.idle;

  initial begin
    drain_last_b  = 0;
    drain_last_aw = 0;
    drain_rise    = 0;
    drain_rises   = 0;
    drain_falls   = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_owned_q.delete();
      drain_idle_r <= 1'b0;
    end else begin
      if (axi_bvalid && axi_bready && drain_owned_q.size() != 0) begin
        if (drain_owned_q[0]) drain_last_b = cycle;
        void'(drain_owned_q.pop_front());
      end
      if (axi_awvalid && axi_awready) begin
        drain_owned_q.push_back(in_ring(0, axi_awaddr) || axi_awaddr == m_wb[0]);
        if (in_ring(0, axi_awaddr) || axi_awaddr == m_wb[0]) drain_last_aw = cycle;
      end
      if (drain_idle && !drain_idle_r) begin
        drain_rise = cycle;
        drain_rises++;
      end
      if (!drain_idle && drain_idle_r) drain_falls++;
      drain_idle_r <= drain_idle;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset-time checks on the ready signals
  // ---------------------------------------------------------------------------
  logic rst_n_d;

  always @(posedge clk) rst_n_d <= rst_n;

  always @(negedge clk) begin
    if (cycle > 1 && !rst_n && !rst_n_d) begin
      if (axil_awready || axil_wready || axil_arready) fail("AXI4-Lite ready high in reset");
      if (axi_awvalid || axi_wvalid) fail("AXI4 valid high in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite response hold and request count
  // ---------------------------------------------------------------------------
  logic        b_wait_r;
  logic        r_wait_r;
  logic [ 1:0] bresp_held_r;
  logic [33:0] r_held_r;
  int          axil_aw_open;
  int          axil_w_open;
  int          axil_ar_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_wait_r     <= 1'b0;
      r_wait_r     <= 1'b0;
      axil_aw_open = 0;
      axil_w_open  = 0;
      axil_ar_open = 0;
    end else begin
      if (b_wait_r && (!axil_bvalid || axil_bresp !== bresp_held_r)) begin
        fail("BVALID dropped or BRESP changed before BREADY");
      end
      if (r_wait_r && (!axil_rvalid || {axil_rresp, axil_rdata} !== r_held_r)) begin
        fail("RVALID dropped or R changed before RREADY");
      end
      if (axil_bvalid && (axil_aw_open == 0 || axil_w_open == 0)) begin
        fail("BVALID without a write address and data taken");
      end
      if (axil_rvalid && axil_ar_open == 0) fail("RVALID without a read address taken");
      b_wait_r     <= axil_bvalid && !axil_bready;
      r_wait_r     <= axil_rvalid && !axil_rready;
      bresp_held_r <= axil_bresp;
      r_held_r     <= {axil_rresp, axil_rdata};
      axil_aw_open += int'(axil_awvalid && axil_awready) - int'(axil_bvalid && axil_bready);
      axil_w_open  += int'(axil_wvalid && axil_wready) - int'(axil_bvalid && axil_bready);
      axil_ar_open += int'(axil_arvalid && axil_arready) - int'(axil_rvalid && axil_rready);
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------
  int unsigned     resp_ready_pct = 100;
  bit              resp_toggle = 1'b0;  // BREADY and RREADY on odd clocks only
  longint unsigned last_b_cycle;
  longint unsigned last_r_cycle;

  // order 0: AW and W together, 1: AW first, 2: W first. gap: clocks between.
  task automatic axil_write(input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp,
                            input int order = 0, input int gap = 0);
    bit aw_done;
    bit w_done;
    bit b_done;
    int wait_count;
    aw_done    = 1'b0;
    w_done     = 1'b0;
    b_done     = 1'b0;
    wait_count = 0;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      if (aw_done || w_done) wait_count++;
      axil_awaddr  = addr;
      axil_wdata   = data;
      axil_wstrb   = strb;
      axil_awvalid = !aw_done && (order != 2 || (w_done && wait_count > gap));
      axil_wvalid  = !w_done && (order != 1 || (aw_done && wait_count > gap));
      #1;
      if (axil_awvalid && axil_awready) aw_done = 1'b1;
      if (axil_wvalid && axil_wready) w_done = 1'b1;
    end
    while (!b_done) begin
      @(negedge clk);
      axil_awvalid = 1'b0;
      axil_wvalid  = 1'b0;
      axil_bready  = resp_toggle ? cycle[0] : ($urandom_range(99, 0) < resp_ready_pct);
      #1;
      if (axil_bvalid && axil_bready) begin
        b_done       = 1'b1;
        resp         = axil_bresp;
        last_b_cycle = cycle;
      end
    end
    @(negedge clk);
    axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    bit ar_done;
    bit r_done;
    ar_done = 1'b0;
    r_done  = 1'b0;
    while (!ar_done) begin
      @(negedge clk);
      axil_araddr  = addr;
      axil_arvalid = 1'b1;
      #1;
      if (axil_arready) ar_done = 1'b1;
    end
    while (!r_done) begin
      @(negedge clk);
      axil_arvalid = 1'b0;
      axil_rready  = resp_toggle ? cycle[0] : ($urandom_range(99, 0) < resp_ready_pct);
      #1;
      if (axil_rvalid && axil_rready) begin
        r_done       = 1'b1;
        data         = axil_rdata;
        resp         = axil_rresp;
        last_r_cycle = cycle;
      end
    end
    @(negedge clk);
    axil_rready = 1'b0;
  endtask

  task automatic wr(input logic [19:0] addr, input logic [31:0] data,
                    input logic [1:0] exp_resp = 2'b00, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp, $urandom_range(2, 0), $urandom_range(2, 0));
    if (resp !== exp_resp) begin
      fail($sformatf("write %h: response %0d expected %0d", addr, resp, exp_resp));
    end
  endtask

  task automatic rd(input logic [19:0] addr, output logic [31:0] data,
                    input logic [1:0] exp_resp = 2'b00);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== exp_resp) begin
      fail($sformatf("read %h: response %0d expected %0d", addr, resp, exp_resp));
    end
  endtask

  task automatic rd_check(input logic [19:0] addr, input logic [31:0] exp, string what);
    logic [31:0] data;
    rd(addr, data);
    check32($sformatf("%s (%h)", what, addr), data, exp);
  endtask

  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Command sink, code memory and readback sources
  // ---------------------------------------------------------------------------
  int unsigned cmd_ready_pct = 100;
  cmd_t        cmd_log[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      cmd_ready = 1'b0;
    end else begin
      cmd_ready = ($urandom_range(99, 0) < cmd_ready_pct);
      #1;
      if (cmd_valid && cmd_ready) cmd_log.push_back(cmd);
    end
  end

  int unsigned cm_ready_pct = 50;
  logic [63:0] cm_mem[logic [CODEMEM_AW-1:0]];
  int unsigned cm_writes;
  int unsigned cm_reads;
  int          cm_countdown;
  logic [63:0] cm_pending_data;

  initial begin
    cm_writes    = 0;
    cm_reads     = 0;
    cm_countdown = -1;
  end

  always @(negedge clk) begin
    cm_rvalid = 1'b0;
    if (!rst_n) begin
      cm_ready     = 1'b0;
      cm_countdown = -1;
    end else begin
      if (cm_countdown == 0) begin
        cm_rvalid = 1'b1;
        cm_rdata  = cm_pending_data;
      end
      if (cm_countdown >= 0) cm_countdown--;
      cm_ready = ($urandom_range(99, 0) < cm_ready_pct);
      #1;
      if (cm_valid && cm_ready) begin
        if (cm_we) begin
          cm_mem[cm_addr] = cm_wdata;
          cm_writes++;
        end else begin
          cm_pending_data = cm_mem.exists(cm_addr) ? cm_mem[cm_addr] : 64'd0;
          cm_countdown    = CM_LATENCY - 1;
          cm_reads++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acquisition window responder
  // ---------------------------------------------------------------------------
  // Answers in the clock after each request, with a response chosen by the
  // address: SLVERR at 0xF00 and up, DECERR at 0xE00 to 0xEFF.
  typedef struct {
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } acq_access_t;

  acq_access_t acq_log[$];

  function automatic logic [1:0] acq_resp_of(input logic [3:0] page);
    if (page == 4'hF) return 2'b10;
    if (page == 4'hE) return 2'b11;
    return 2'b00;
  endfunction

  function automatic logic [31:0] acq_data_of(input logic [11:0] addr);
    return {8'hA5, 4'd0, addr, 8'h5A};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_reg_rdata <= '0;
      acq_reg_resp  <= 2'b00;
    end else if (acq_reg_valid) begin
      acq_log.push_back('{write: acq_reg_write, addr: acq_reg_addr, wdata: acq_reg_wdata,
                          wstrb: acq_reg_wstrb});
      acq_reg_rdata <= acq_reg_write ? $urandom() : acq_data_of(acq_reg_addr);
      acq_reg_resp  <= acq_resp_of(acq_reg_addr[11:8]);
    end else begin
      acq_reg_rdata <= $urandom();
      acq_reg_resp  <= 2'($urandom());
    end
  end

  // ---------------------------------------------------------------------------
  // Record sources and the ring model
  // ---------------------------------------------------------------------------
  // Sources 0 (time base) and 1 (errors) feed ring 0, source 2 feeds ring 1.
  typedef struct {
    logic [39:0] addr;
    rec_t        rec;
  } expect_t;

  rec_t            src_q[3][$];
  int unsigned     src_gap_pct = 0;
  logic [2:0]      src_taken;
  bit              model_on = 1'b1;
  bit              m_enable[RINGS];
  int unsigned     m_size[RINGS];
  logic [39:0]     m_base[RINGS];
  logic [39:0]     m_wb[RINGS];
  int unsigned     m_issue[RINGS];
  int unsigned     m_ci[RINGS];
  int unsigned     m_drops[RINGS];
  int unsigned     m_accepted[RINGS];
  expect_t         m_expect[RINGS][$];

  // Ring and source numbers are int, of which only the low bits index arrays
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int ring_of_source(int s);
    return (s == 2) ? 1 : 0;
  endfunction

  function automatic void model_accept(int r, rec_t rec);
    expect_t e;
    m_accepted[r]++;
    if (!model_on) return;
    if (!m_enable[r] || (m_issue[r] - m_ci[r]) >= (32'd1 << m_size[r])) begin
      m_drops[r]++;
    end else begin
      e.addr = m_base[r] + {18'd0, 16'(m_issue[r] & ((32'd1 << m_size[r]) - 1)), 6'd0};
      e.rec  = rec;
      m_expect[r].push_back(e);
      m_issue[r]++;
    end
  endfunction

  initial src_taken = '0;

  always @(negedge clk) begin
    if (!rst_n) begin
      src_valid = '0;
      src_taken = '0;
    end else begin
      for (int s = 0; s < 3; s++) begin
        if (src_taken[s]) begin
          src_valid[s] = 1'b0;
          src_taken[s] = 1'b0;
        end
        if (!src_valid[s] && src_q[s].size() != 0 && $urandom_range(99, 0) >= src_gap_pct) begin
          src_valid[s] = 1'b1;
          src_rec[s]   = src_q[s].pop_front();
        end
      end
      #1;
      if (src_valid[0] && src_ready[0] && src_valid[1] && src_ready[1]) begin
        fail("two measurement sources taken in one clock");
      end
      for (int s = 0; s < 3; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          src_taken[s] = 1'b1;
          model_accept(ring_of_source(s), src_rec[s]);
        end
      end
    end
  end

  int unsigned rec_seq = 0;

  function automatic rec_t make_rec(int s, logic [7:0] kind);
    rec_t rec;
    for (int w = 0; w < 8; w++) rec[w] = {$urandom(), $urandom()};
    rec[0][7:0] = kind;
    rec[1]      = {32'(rec_seq), 32'(s)};
    rec_seq++;
    return rec;
  endfunction

  task automatic produce(int s, int n, logic [7:0] kind = 8'h00);
    logic [7:0] k;
    for (int i = 0; i < n; i++) begin
      if (kind != 8'h00) k = kind;
      else if (s == 2) k = REC_SYMBOL;
      else if (s == 1) k = REC_ERROR;
      else k = ($urandom_range(3, 0) == 0) ? REC_MARKER : REC_MEAS;
      src_q[s].push_back(make_rec(s, k));
    end
  endtask

  // Ring set-up through the registers, mirrored in the model
  function automatic logic [19:0] ring_reg(int r, logic [19:0] offset_in_ring);
    return REG_RING0 + 20'(r) * RING_STRIDE + offset_in_ring;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  task automatic ring_setup(int r, logic [39:0] base, int size, logic [39:0] wb_addr, bit wb_en);
    wr(ring_reg(r, R_CTRL), 32'd0);
    wr(ring_reg(r, R_BASE_LO), base[31:0]);
    wr(ring_reg(r, R_BASE_HI), 32'(base[39:32]));
    wr(ring_reg(r, R_SIZE_LOG2), 32'(size));
    wr(ring_reg(r, R_WB_LO), wb_addr[31:0]);
    wr(ring_reg(r, R_WB_HI), 32'(wb_addr[39:32]));
    wr(ring_reg(r, R_CI), 32'd0);
    m_base[r]   = {base[39:6], 6'd0};
    m_size[r]   = size;
    m_wb[r]     = {wb_addr[39:3], 3'd0};
    m_issue[r]  = 0;
    m_ci[r]     = 0;
    m_enable[r] = 1'b1;
    wr(ring_reg(r, R_CTRL), {30'd0, wb_en, 1'b1});
  endtask

  task automatic set_ci(int r, int unsigned ci);
    wr(ring_reg(r, R_CI), ci);
    m_ci[r] = ci;
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      if (src_q[0].size() + src_q[1].size() + src_q[2].size() != 0 || src_valid != '0
          || u_mem.pending() != 0 || axi_awvalid || axi_wvalid) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  // Record bursts of one ring in bus order, and its write-back values
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit in_ring(int r, logic [39:0] addr);
    return addr >= m_base[r] && addr < m_base[r] + {17'd0, 17'(32'd1 << m_size[r]), 6'd0};
  endfunction

  function automatic int count_record_ok(int r, longint unsigned prior);
    int n;
    n = 0;
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].beats == 8 && in_ring(r, u_mem.log_q[i].addr)
          && u_mem.log_q[i].resp == 2'b00 && u_mem.log_q[i].b_cycle != 0
          && u_mem.log_q[i].b_cycle < prior) begin
        n++;
      end
    end
    return n;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Bus log against the model, then the ring registers
  task automatic check_ring(int r, bit wb_en);
    int          k;
    logic [31:0] value;
    logic [31:0] last_wb;
    int          wb_count;
    k        = 0;
    last_wb  = 0;
    wb_count = 0;
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].beats == 8 && in_ring(r, u_mem.log_q[i].addr)) begin
        if (k >= m_expect[r].size()) begin
          fail($sformatf("ring %0d: unexpected record at %h", r, u_mem.log_q[i].addr));
        end else begin
          if (u_mem.log_q[i].addr !== m_expect[r][k].addr) begin
            fail($sformatf("ring %0d record %0d: address %h expected %h", r, k,
                           u_mem.log_q[i].addr, m_expect[r][k].addr));
          end
          if (u_mem.log_q[i].data !== m_expect[r][k].rec) begin
            fail($sformatf("ring %0d record %0d: data mismatch", r, k));
          end
        end
        k++;
      end else if (u_mem.log_q[i].beats == 1 && u_mem.log_q[i].addr == m_wb[r]) begin
        value = u_mem.log_q[i].data[0][31:0];
        if (!wb_en) fail($sformatf("ring %0d: write-back while disabled", r));
        if (u_mem.log_q[i].data[0][63:32] != 0) fail("write-back upper word not zero");
        if (wb_count != 0 && value < last_wb) fail($sformatf("ring %0d: write-back went back", r));
        if (value > 32'(count_record_ok(r, u_mem.log_q[i].aw_cycle))) begin
          fail($sformatf("ring %0d: write-back %0d ahead of responses", r, value));
        end
        last_wb = value;
        wb_count++;
      end
    end
    if (k != m_expect[r].size()) begin
      fail($sformatf("ring %0d: %0d records written, %0d expected", r, k, m_expect[r].size()));
    end
    rd_check(ring_reg(r, R_PI), m_issue[r], $sformatf("ring %0d PI", r));
    rd_check(ring_reg(r, R_DROPS), m_drops[r], $sformatf("ring %0d drops", r));
    if (wb_en && m_issue[r] != 0) check32($sformatf("ring %0d last write-back", r), last_wb, m_issue[r]);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and default inputs
  // ---------------------------------------------------------------------------
  task automatic drive_idle_inputs();
    axil_awvalid   = 1'b0;
    axil_wvalid    = 1'b0;
    axil_arvalid   = 1'b0;
    axil_bready    = 1'b0;
    axil_rready    = 1'b0;
    axil_awaddr    = '0;
    axil_araddr    = '0;
    axil_wdata     = '0;
    axil_wstrb     = '0;
    gap_pulse      = '0;
    cmd_refused    = 1'b0;
    rb_valid       = 1'b0;
    overrun_pulse  = '0;
    irq_overrun    = 1'b0;
    irq_readback   = 1'b0;
    hist_done      = '0;
    pps_issued     = 1'b0;
    pps_missed     = 1'b0;
    lol_event      = 1'b0;
    acq_irq_event  = 1'b0;
    acq_rec_valid  = 1'b0;
    acq_rec        = '0;
    acq_rec_cancel = 1'b0;
  endtask

  task automatic randomize_status_inputs();
    index        = 48'({$urandom(), $urandom()});
    offset       = 48'({$urandom(), $urandom()});
    offset_valid = 1'($urandom_range(1, 0));
    for (int s = 0; s < STREAMS; s++) begin
      stream_running[s]     = 1'($urandom_range(1, 0));
      stream_start_index[s] = 48'({$urandom(), $urandom()});
      wblock[s]             = 38'({$urandom(), $urandom()});
    end
    rb_channel   = '0;
    rb_words     = '0;
    for (int c = 0; c < CHANNELS; c++) ch_status[c] = ch_status_t'($urandom());
    util_busy    = 48'({$urandom(), $urandom()});
    util_elapsed = 48'({$urandom(), $urandom()});
    marked_index = 48'({$urandom(), $urandom()});
    marked_num   = 16'($urandom());
    for (int s = 0; s < STREAMS; s++) begin
      blank_count[s] = $urandom();
      for (int w = 0; w < $bits(hist_t) / 32 + 1; w++) begin
        hist[s] = hist_t'({hist[s], $urandom()});
      end
    end
    pps_index = 48'({$urandom(), $urandom()});
    pps_count = 16'($urandom());
  endtask

  task automatic reset_dut(int cycles_in_reset = 5);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle_inputs();
    repeat (cycles_in_reset) @(negedge clk);
    for (int s = 0; s < 3; s++) src_q[s].delete();
    for (int r = 0; r < RINGS; r++) begin
      m_enable[r]   = 1'b0;
      m_issue[r]    = 0;
      m_ci[r]       = 0;
      m_drops[r]    = 0;
      m_accepted[r] = 0;
      m_size[r]     = 1;
      m_base[r]     = '0;
      m_wb[r]       = '0;
      m_expect[r].delete();
    end
    u_mem.clear_log();
    cmd_log.delete();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------
  typedef enum int {
    K_RO,
    K_RW,
    K_W1C,
    K_WO
  } kind_e;

  typedef struct {
    logic [19:0] addr;
    kind_e       kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    string       name;
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(logic [19:0] a, kind_e k, logic [31:0] rv, logic [31:0] m,
                                  string n);
    reg_t e;
    e.addr        = a;
    e.kind        = k;
    e.reset_value = rv;
    e.mask        = m;
    e.name        = n;
    regs.push_back(e);
  endfunction

  // Reset values of registers that reflect inputs are taken from the inputs
  function automatic logic [31:0] status_reset();
    return {23'd0, offset_valid, 8'd0};
  endfunction

  function automatic void build_table();
    logic [31:0] params;
    params = {12'd0, 4'($clog2(FFT_MAX)), 1'b0, 3'(SAMPLE_BITS), 1'b0, 3'(STREAMS), 8'(CHANNELS)};
    regs.delete();
    add_reg(REG_ID, K_RO, ID_VALUE, 0, "ID");
    add_reg(REG_PARAMS, K_RO, params, 0, "PARAMS");
    add_reg(REG_VERSION, K_RO, VERSION_VALUE, 0, "VERSION");
    add_reg(REG_CTRL, K_RW, 32'h2, 32'h3, "CTRL");
    add_reg(REG_STATUS, K_W1C, status_reset(), 32'h0, "STATUS");
    add_reg(REG_INDEX_LO, K_RO, index[31:0], 0, "INDEX_LO");
    add_reg(REG_OFFSET_LO, K_RO, offset[31:0], 0, "OFFSET_LO");
    add_reg(REG_OFFSET_HI, K_RO, {16'd0, offset[47:32]}, 0, "OFFSET_HI");
    add_reg(REG_UTIL_BUSY_LO, K_RO, util_busy[31:0], 0, "UTIL_BUSY_LO");
    add_reg(REG_UTIL_ELAP_LO, K_RO, util_elapsed[31:0], 0, "UTIL_ELAP_LO");
    add_reg(REG_UTIL_CTRL, K_WO, 0, 0, "UTIL_CTRL");
    add_reg(REG_IRQ_STATUS, K_W1C, 0, 0, "IRQ_STATUS");
    add_reg(REG_IRQ_ENABLE, K_RW, 0, 32'h3FFF, "IRQ_ENABLE");
    for (int w = 0; w < 4; w++) begin
      logic [31:0] active_word;
      active_word = '0;
      for (int b = 0; b < 32; b++) begin
        if (32 * w + b < CHANNELS) active_word[b] = ch_status[32*w+b].active;
      end
      add_reg(REG_OVERRUN0 + 20'(4 * w), K_W1C, 0, 0, $sformatf("OVERRUN%0d", w));
      add_reg(REG_ACTIVE0 + 20'(4 * w), K_RO, active_word, 0, $sformatf("ACTIVE%0d", w));
    end
    for (int s = 0; s < STREAMS; s++) begin
      logic [19:0] sb;
      sb = REG_STREAM0 + 20'(s) * STREAM_STRIDE;
      add_reg(sb + S_CTRL, K_RW, 0, 32'hFF, $sformatf("S%0d_CTRL", s));
      add_reg(sb + S_MIX_RATE, K_RW, 0, 32'hFFFF_FFFF, $sformatf("S%0d_MIX_RATE", s));
      add_reg(sb + S_MIX_PHASE, K_RW, 0, 32'hFFFF_FFFF, $sformatf("S%0d_MIX_PHASE", s));
      add_reg(sb + S_START_LO, K_RO, stream_start_index[s][31:0], 0, $sformatf("S%0d_START_LO", s));
      add_reg(sb + S_START_HI, K_RO, {16'd0, stream_start_index[s][47:32]}, 0,
              $sformatf("S%0d_START_HI", s));
      add_reg(sb + S_BLOCK, K_RO, wblock[s][31:0], 0, $sformatf("S%0d_BLOCK", s));
      add_reg(sb + S_STATUS, K_RO, {31'd0, stream_running[s]}, 0, $sformatf("S%0d_STATUS", s));
    end
    for (int r = 0; r < RINGS; r++) begin
      add_reg(ring_reg(r, R_BASE_LO), K_RW, 0, 32'hFFFF_FFC0, $sformatf("R%0d_BASE_LO", r));
      add_reg(ring_reg(r, R_BASE_HI), K_RW, 0, 32'hFF, $sformatf("R%0d_BASE_HI", r));
      add_reg(ring_reg(r, R_SIZE_LOG2), K_RW, 0, 32'h1F, $sformatf("R%0d_SIZE_LOG2", r));
      add_reg(ring_reg(r, R_CTRL), K_RW, 0, 32'h3, $sformatf("R%0d_CTRL", r));
      add_reg(ring_reg(r, R_PI), K_RO, 0, 0, $sformatf("R%0d_PI", r));
      add_reg(ring_reg(r, R_CI), K_RW, 0, 32'hFFFF_FFFF, $sformatf("R%0d_CI", r));
      add_reg(ring_reg(r, R_WB_LO), K_RW, 0, 32'hFFFF_FFF8, $sformatf("R%0d_WB_LO", r));
      add_reg(ring_reg(r, R_WB_HI), K_RW, 0, 32'hFF, $sformatf("R%0d_WB_HI", r));
      add_reg(ring_reg(r, R_STATUS), K_RO, 32'd1 << R_STATUS_IDLE, 0, $sformatf("R%0d_STATUS", r));
      add_reg(ring_reg(r, R_DROPS), K_RO, 0, 0, $sformatf("R%0d_DROPS", r));
    end
    add_reg(REG_TB_CTRL, K_RW, 0, 32'h1, "TB_CTRL");
    add_reg(REG_TICK_PERIOD, K_RW, 0, 32'hFFFF_FFFF, "TICK_PERIOD");
    add_reg(REG_TICK_PHASE_LO, K_RW, 0, 32'hFFFF_FFFF, "TICK_PHASE_LO");
    add_reg(REG_TICK_PHASE_HI, K_RW, 0, 32'hFFFF, "TICK_PHASE_HI");
    add_reg(REG_MARKED_LO, K_RO, marked_index[31:0], 0, "MARKED_LO");
    add_reg(REG_MARKED_HI, K_RO, {16'd0, marked_index[47:32]}, 0, "MARKED_HI");
    add_reg(REG_MARKED_NUM, K_RO, {16'd0, marked_num}, 0, "MARKED_NUM");
    add_reg(REG_PPS_CTRL, K_RW, 0, 32'h1, "PPS_CTRL");
    add_reg(REG_PPS_PERIOD, K_RW, 0, 32'hFFFF_FFFF, "PPS_PERIOD");
    add_reg(REG_PPS_WIDTH, K_RW, 0, 32'h00FF_FFFF, "PPS_WIDTH");
    add_reg(REG_PPS_PHASE_LO, K_RW, 0, 32'hFFFF_FFFF, "PPS_PHASE_LO");
    add_reg(REG_PPS_PHASE_HI, K_RW, 0, 32'hFFFF, "PPS_PHASE_HI");
    add_reg(REG_PPS_INDEX_LO, K_RO, pps_index[31:0], 0, "PPS_INDEX_LO");
    add_reg(REG_PPS_STATUS, K_W1C, {16'd0, pps_count}, 0, "PPS_STATUS");
    for (int s = 0; s < STREAMS; s++) begin
      logic [19:0] bb;
      logic [19:0] hb;
      bb = REG_BLANK0 + 20'(s) * BLANK_STRIDE;
      hb = REG_HIST0 + 20'(s) * HIST_STRIDE;
      add_reg(bb + B_CTRL, K_RW, 0, 32'h0000_0F01, $sformatf("BLANK%0d_CTRL", s));
      add_reg(bb + B_EXT, K_RW, 0, 32'hFFFF_000F, $sformatf("BLANK%0d_EXT", s));
      add_reg(bb + B_COUNT, K_RO, blank_count[s], 0, $sformatf("BLANK%0d_COUNT", s));
      add_reg(hb + H_CTRL, K_RW, 0, 32'hFFFF_0001, $sformatf("HIST%0d_CTRL", s));
      add_reg(hb + H_STATUS, K_RO, {15'd0, hist[s].valid, hist[s].windows}, 0,
              $sformatf("HIST%0d_STATUS", s));
      add_reg(hb + H_START, K_RO, hist[s].start, 0, $sformatf("HIST%0d_START", s));
      add_reg(hb + H_NEG, K_RO, {hist[s].neg[1], hist[s].neg[0]}, 0, $sformatf("HIST%0d_NEG", s));
      for (int w = 0; w < 4; w++) begin
        add_reg(hb + H_I0 + 20'(4 * w), K_RO, {hist[s].mag[0][2*w+1], hist[s].mag[0][2*w]}, 0,
                $sformatf("HIST%0d_I%0d", s, w));
        add_reg(hb + H_Q0 + 20'(4 * w), K_RO, {hist[s].mag[1][2*w+1], hist[s].mag[1][2*w]}, 0,
                $sformatf("HIST%0d_Q%0d", s, w));
      end
    end
    for (int w = 0; w < SHADOW_WORDS; w++) begin
      add_reg(REG_SHADOW0 + 20'(4 * w), K_RW, 0, 32'hFFFF_FFFF, $sformatf("SHADOW%0d", w));
    end
    add_reg(REG_CMDQ_STATUS, K_RO, 32'h100, 0, "CMDQ_STATUS");
    add_reg(REG_RB_STATUS, K_RO, 0, 0, "RB_STATUS");
    for (int w = 0; w < RB_WORDS; w++) begin
      add_reg(REG_RB0 + 20'(4 * w), K_RO, 0, 0, $sformatf("RB%0d", w));
    end
    for (int c = 0; c < CHANNELS; c++) begin
      add_reg(REG_CH_STATUS0 + 20'(4 * c), K_RO,
              {8'd0, ch_status[c].gen, ch_status[c].session, 5'd0, ch_status[c].overrun,
               ch_status[c].configured, ch_status[c].active}, 0, $sformatf("CH_STATUS%0d", c));
    end
  endfunction

  function automatic bit is_stream_ctrl(logic [19:0] addr);
    for (int s = 0; s < STREAMS; s++) begin
      if (addr == REG_STREAM0 + 20'(s) * STREAM_STRIDE + S_CTRL) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Reset values, then access types and byte strobes on every register
  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] prior;
    logic [3:0]  strb;
    logic [31:0] bytes;
    build_table();
    foreach (regs[i]) rd_check(regs[i].addr, regs[i].reset_value, {regs[i].name, " reset"});

    // Reading the lower half captures the upper half
    rd_check(REG_INDEX_LO, index[31:0], "INDEX_LO");
    value = {16'd0, index[47:32]};
    index = 48'({$urandom(), $urandom()});
    rd_check(REG_INDEX_HI, value, "INDEX_HI captured");
    rd_check(REG_UTIL_BUSY_LO, util_busy[31:0], "UTIL_BUSY_LO");
    value     = {16'd0, util_busy[47:32]};
    util_busy = 48'({$urandom(), $urandom()});
    rd_check(REG_UTIL_BUSY_HI, value, "UTIL_BUSY_HI captured");
    rd_check(REG_UTIL_ELAP_LO, util_elapsed[31:0], "UTIL_ELAP_LO");
    value        = {16'd0, util_elapsed[47:32]};
    util_elapsed = 48'({$urandom(), $urandom()});
    rd_check(REG_UTIL_ELAP_HI, value, "UTIL_ELAP_HI captured");
    build_table();

    // Full writes. Stream enables stay clear so the frozen-field rules of a
    // running stream do not apply here.
    foreach (regs[i]) begin
      value = $urandom();
      if (is_stream_ctrl(regs[i].addr)) value[0] = 1'b0;
      case (regs[i].kind)
        K_RW: begin
          wr(regs[i].addr, value);
          rd_check(regs[i].addr, value & regs[i].mask, {regs[i].name, " write"});
        end
        K_RO: begin
          if (regs[i].addr == REG_INDEX_LO || regs[i].addr == REG_UTIL_BUSY_LO
              || regs[i].addr == REG_UTIL_ELAP_LO) begin
            wr(regs[i].addr, value);
          end else begin
            rd(regs[i].addr, prior);
            wr(regs[i].addr, value);
            rd_check(regs[i].addr, prior, {regs[i].name, " read only"});
          end
        end
        K_WO: begin
          if (regs[i].addr != REG_UTIL_CTRL) wr(regs[i].addr, value);
          rd_check(regs[i].addr, 0, {regs[i].name, " write only"});
        end
        default: ;
      endcase
    end

    // Byte strobes on read-write registers
    foreach (regs[i]) begin
      if (regs[i].kind == K_RW) begin
        rd(regs[i].addr, prior);
        value = $urandom();
        if (is_stream_ctrl(regs[i].addr)) value[0] = 1'b0;
        strb  = 4'($urandom_range(14, 1));
        bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        wr(regs[i].addr, value, 2'b00, strb);
        rd_check(regs[i].addr, ((prior & ~bytes) | (value & bytes)) & regs[i].mask,
                 {regs[i].name, " strobes"});
      end
    end
  endtask

  // Unmapped addresses and error responses
  task automatic test_decode();
    logic [19:0] holes[$];
    logic [31:0] data;
    logic [31:0] prior;
    holes = '{20'h00034, 20'h00038, 20'h0003C, 20'h00048, 20'h0004C, 20'h00070, 20'h000FC,
              20'h0011C, 20'h00228, 20'h0023C, 20'h002C0, 20'h002FC, 20'h0031C, 20'h00320,
              20'h003FC, 20'h00488, 20'h0048C, 20'h00494, 20'h004E0, 20'h004FC, 20'h00500,
              20'h007FC, 20'h00A00, 20'h00FFC, 20'h02000, 20'h7FFFC, 20'hA0000, 20'hFFFFC,
              20'h0033C, 20'h00360, 20'h00C0C, 20'h00C3C, 20'h00D30, 20'h00D3C, 20'h00E00};
    for (int s = STREAMS; s < 4; s++) begin
      holes.push_back(REG_STREAM0 + 20'(s) * STREAM_STRIDE);
      holes.push_back(REG_BLANK0 + 20'(s) * BLANK_STRIDE);
      holes.push_back(REG_HIST0 + 20'(s) * HIST_STRIDE + H_NEG);
    end
    if (CHANNELS < MAX_CHANNELS) begin
      holes.push_back(REG_CH_STATUS0 + 20'(4 * CHANNELS));
      holes.push_back(REG_CH_STATUS0 + 20'(4 * (MAX_CHANNELS - 1)));
    end
    foreach (holes[i]) begin
      rd(holes[i], data, 2'b11);
      check32($sformatf("DECERR read data at %h", holes[i]), data, 0);
      wr(holes[i], $urandom(), 2'b11);
    end

    // A write to a hole leaves its neighbour alone
    wr(REG_SHADOW0 + 20'h7C, 32'h1234_5678);
    wr(20'h00500, 32'hFFFF_FFFF, 2'b11);
    rd_check(REG_SHADOW0 + 20'h7C, 32'h1234_5678, "SHADOW31 after hole write");

    // Partial strobes on CMD and code memory
    wr(REG_CMD, 32'h0000_0105, 2'b10, 4'h7);
    rd_check(REG_CMDQ_STATUS, 32'h100, "CMDQ_STATUS after partial CMD");
    rd(REG_CODEMEM, prior);
    wr(REG_CODEMEM, 32'hDEAD_BEEF, 2'b10, 4'h3);
    wr(REG_CODEMEM + 20'h4, 32'hDEAD_BEEF, 2'b10, 4'hE);
    if (cm_writes != 0) fail("code memory written by a partial-strobe write");
    rd_check(REG_CODEMEM, prior, "code memory after refused writes");
    if (cmd_log.size() != 0) fail("partial CMD reached the queue");

    // Read-only and write-only registers answer OKAY
    wr(REG_ID, 32'h0);
    rd_check(REG_ID, ID_VALUE, "ID after write");
  endtask

  // ---------------------------------------------------------------------------
  // Identification registers
  // ---------------------------------------------------------------------------
  // Expected words are written out from the specification's identification
  // table, not taken from the register package.
  task automatic read_at_release(input logic [19:0] addr, output logic [31:0] data,
                                 output logic [1:0] resp);
    @(negedge clk);
    rst_n = 1'b0;
    clocks(3);
    axil_araddr  = addr;
    axil_arvalid = 1'b1;
    rst_n        = 1'b1;
    #1;
    while (!axil_arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_rready  = 1'b1;
    #1;
    while (!axil_rvalid) begin
      @(negedge clk);
      #1;
    end
    data = axil_rdata;
    resp = axil_rresp;
    @(negedge clk);
    axil_rready = 1'b0;
  endtask

  task automatic test_ident();
    logic [19:0] addr      [3];
    logic [31:0] expected  [3];
    string       name      [3];
    logic [19:0] holes     [$];
    logic [31:0] data;
    logic [1:0]  resp;
    logic [31:0] ctrl_before;
    logic [31:0] irq_enable_before;

    addr     = '{20'h00000, 20'h00004, 20'h0007C};
    name     = '{"ID", "PARAMS", "VERSION"};
    expected = '{
      32'h4447_4E31,
      32'(CHANNELS) | (32'(STREAMS) << 8) | (32'(SAMPLE_BITS) << 12) | (32'($clog2(FFT_MAX)) << 16),
      32'h0001_0000
    };
    $display("ident: ID %h PARAMS %h VERSION %h expected", expected[0], expected[1], expected[2]);

    // First clock after reset
    foreach (addr[i]) begin
      read_at_release(addr[i], data, resp);
      check32($sformatf("%s in the first clock after reset", name[i]), data, expected[i]);
      check32($sformatf("%s response in the first clock after reset", name[i]), 32'(resp), 0);
    end

    // Writes are ignored with OKAY and touch no neighbour
    wr(REG_CTRL, 32'h1);
    wr(REG_IRQ_ENABLE, 32'h2A5A);
    rd(REG_CTRL, ctrl_before);
    rd(REG_IRQ_ENABLE, irq_enable_before);
    foreach (addr[i]) begin
      rd_check(addr[i], expected[i], name[i]);
      wr(addr[i], ~expected[i]);
      rd_check(addr[i], expected[i], $sformatf("%s after writing its complement", name[i]));
      wr(addr[i], 32'hFFFF_FFFF, 2'b00, 4'(1 << i));
      wr(addr[i], 32'h0000_0000, 2'b00, 4'hF);
      rd_check(addr[i], expected[i], $sformatf("%s after strobed writes", name[i]));
    end
    rd_check(REG_CTRL, ctrl_before, "CTRL after writes to the identification registers");
    rd_check(REG_IRQ_ENABLE, irq_enable_before,
             "IRQ_ENABLE after writes to the identification registers");

    // Word 31 answers in the global page only
    holes = '{20'h00070, 20'h00074, 20'h00078, 20'h0017C, 20'h0027C, 20'h00F7C};
    foreach (holes[i]) begin
      rd(holes[i], data, 2'b11);
      check32($sformatf("DECERR read data at %h", holes[i]), data, 0);
      wr(holes[i], 32'hFFFF_FFFF, 2'b11);
    end
    foreach (addr[i]) rd_check(addr[i], expected[i], $sformatf("%s at the end", name[i]));
  endtask

  // AW/W ordering, response stalls and write-before-read
  task automatic test_axil_order();
    logic [1:0]  resp;
    logic [1:0]  rresp;
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] prior;
    resp_ready_pct = 40;
    for (int order = 0; order < 3; order++) begin
      for (int gap = 0; gap < 4; gap++) begin
        value = $urandom();
        axil_write(REG_SHADOW0 + 20'(4 * gap), value, 4'hF, resp, order, gap);
        check32("write response", 32'(resp), 0);
        rd_check(REG_SHADOW0 + 20'(4 * gap), value, $sformatf("order %0d gap %0d", order, gap));
      end
    end

    // Write and read presented in the same clock. A whole write goes first,
    // and a read taken beside the first half of a write goes ahead of it.
    rd(REG_SHADOW0 + 20'h10, prior);
    for (int trial = 0; trial < 6; trial++) begin
      value = $urandom();
      fork
        axil_write(REG_SHADOW0 + 20'h10, value, 4'hF, resp, trial % 3, 0);
        axil_read(REG_SHADOW0 + 20'h10, data, rresp);
      join
      check32("concurrent write response", 32'(resp), 0);
      check32("concurrent read response", 32'(rresp), 0);
      if (trial % 3 == 0) begin
        check32("read after concurrent write", data, value);
        if (last_b_cycle >= last_r_cycle) fail("read completed before the concurrent write");
      end else begin
        check32("read beside the first half of a write", data, prior);
        if (last_r_cycle >= last_b_cycle) fail("read waited for a write with one half taken");
      end
      prior = value;
    end

    // Read presented first is served first
    value = $urandom();
    fork
      axil_read(REG_SHADOW0 + 20'h14, data, rresp);
      begin
        @(negedge clk);
        @(negedge clk);
        axil_write(REG_SHADOW0 + 20'h14, value, 4'hF, resp, 0, 0);
      end
    join
    if (data == value) fail("read issued before a write saw the write");
    resp_ready_pct = 100;
  endtask

  // Eight-entry queue, SLVERR on the ninth, order and shadow copies
  task automatic test_cmdq();
    cmd_t        exp_q[$];
    cmd_t        e;
    logic [31:0] data;
    logic [31:0] cmd_word;
    cmd_ready_pct = 0;
    clocks(4);
    for (int n = 0; n < CMDQ_DEPTH; n++) begin
      for (int w = 0; w < SHADOW_WORDS; w++) begin
        if ($urandom_range(3, 0) == 0 || n == 0) begin
          e.shadow[w] = $urandom();
          wr(REG_SHADOW0 + 20'(4 * w), e.shadow[w]);
        end
      end
      e.op             = cmd_op_e'($urandom_range(5, 1));
      e.channel        = ch_t'($urandom_range(MAX_CHANNELS - 1, 0));
      e.start_at_block = 1'($urandom_range(1, 0));
      cmd_word         = {15'd0, e.start_at_block, 1'b0, e.channel, 4'd0, e.op};
      wr(REG_CMD, cmd_word | ($urandom() & 32'hFFFE_8070));
      exp_q.push_back(e);
      rd_check(REG_CMDQ_STATUS, 32'(n + 1), "CMDQ_STATUS while filling");
    end
    rd_check(REG_STATUS, status_reset(), "STATUS before overflow");
    wr(REG_CMD, 32'h0000_0003, 2'b10);
    rd_check(REG_STATUS, status_reset() | 32'h2, "STATUS.CMDQ_FULL");
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_CMD_ERROR]) fail("IRQ_CMD_ERROR not set on full queue");
    rd_check(REG_CMDQ_STATUS, 32'd8, "CMDQ_STATUS full");
    wr(REG_STATUS, 32'h2);
    rd_check(REG_STATUS, status_reset(), "STATUS.CMDQ_FULL cleared");

    cmd_ready_pct = 30;
    while (cmd_log.size() < CMDQ_DEPTH) @(negedge clk);
    clocks(20);
    if (cmd_log.size() != CMDQ_DEPTH) fail($sformatf("%0d commands left the queue", cmd_log.size()));
    foreach (cmd_log[i]) begin
      if (i < exp_q.size() && cmd_log[i] !== exp_q[i]) fail($sformatf("command %0d differs", i));
    end
    rd_check(REG_CMDQ_STATUS, 32'h100, "CMDQ_STATUS empty");

    // Readback capture and its clearing by the next READBACK
    cmd_log.delete();
    @(negedge clk);
    rb_valid   = 1'b1;
    rb_channel = 7'd77;
    for (int w = 0; w < RB_WORDS; w++) rb_words[w] = $urandom();
    irq_readback = 1'b1;
    @(negedge clk);
    rb_valid     = 1'b0;
    irq_readback = 1'b0;
    for (int w = 0; w < RB_WORDS; w++) begin
      rd_check(REG_RB0 + 20'(4 * w), rb_words[w], $sformatf("RB%0d", w));
    end
    rd_check(REG_RB_STATUS, {17'd0, 7'd77, 8'd1}, "RB_STATUS valid");
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_READBACK]) fail("IRQ_READBACK not set");
    wr(REG_CMD, {24'd0, 8'h05});
    rd_check(REG_RB_STATUS, {17'd0, 7'd77, 8'd0}, "RB_STATUS cleared by READBACK");
    while (cmd_log.size() < 1) @(negedge clk);
    if (cmd_log[0].op != CMD_READBACK) fail("READBACK not queued");
    cmd_ready_pct = 100;
  endtask

  // Stream, control, status, interrupt and time base registers
  // OVERRUN words clear only on a write of their own address, bit by bit
  task automatic test_overrun_clear();
    @(negedge clk);
    overrun_pulse    = '0;
    overrun_pulse[0] = 1'b1;
    overrun_pulse[1] = 1'b1;
    @(negedge clk);
    overrun_pulse = '0;
    rd_check(REG_OVERRUN0, 32'h3, "OVERRUN0 set");
    wr(REG_STATUS, 32'hFFFF_FFFF);
    wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    if (CHANNELS > 32) wr(REG_OVERRUN0 + 20'd4, 32'hFFFF_FFFF);
    rd_check(REG_OVERRUN0, 32'h3, "OVERRUN0 kept through writes of other registers");
    wr(REG_OVERRUN0, 32'h1);
    rd_check(REG_OVERRUN0, 32'h2, "OVERRUN0 bit 0 cleared alone");
    wr(REG_OVERRUN0, 32'h2);
    rd_check(REG_OVERRUN0, 32'h0, "OVERRUN0 cleared");
  endtask

  task automatic test_control();
    logic [31:0] data;
    logic [19:0] sb;
    stream_cfg_t exp;

    // Stream write rules
    for (int s = 0; s < STREAMS; s++) begin
      sb = REG_STREAM0 + 20'(s) * STREAM_STRIDE;
      wr(sb + S_CTRL, 32'h0000_00A6);
      wr(sb + S_MIX_PHASE, 32'h1111_2222);
      wr(sb + S_MIX_RATE, 32'h3333_4444);
      wr(sb + S_CTRL, 32'h0000_0051);
      rd_check(sb + S_CTRL, 32'h0000_0051, "S_CTRL enable with new fields");
      wr(sb + S_CTRL, 32'h0000_00FF);
      wr(sb + S_MIX_PHASE, 32'h5555_6666);
      wr(sb + S_MIX_RATE, 32'h7777_8888);
      rd_check(sb + S_CTRL, 32'h0000_0051, "S_CTRL fields frozen while enabled");
      rd_check(sb + S_MIX_PHASE, 32'h1111_2222, "S_MIX_PHASE frozen while enabled");
      rd_check(sb + S_MIX_RATE, 32'h7777_8888, "S_MIX_RATE live while enabled");
      exp = stream_cfg[s];
      if (!exp.enable || exp.mix_en || exp.decim_log2 != 2'd0 || exp.shift != 4'd5
          || exp.mix_rate != 32'h7777_8888 || exp.mix_phase != 32'h1111_2222) begin
        fail($sformatf("o_stream_cfg[%0d] does not follow the registers", s));
      end
    end

    // Source change refused while a stream is enabled, the rest applies
    wr(REG_CTRL, 32'h1);
    rd_check(REG_CTRL, 32'h0, "CTRL source refused, backpressure written");
    if (source !== 1'b0 || backpressure !== 1'b0) fail("CTRL outputs after refused change");
    rd_check(REG_STATUS, status_reset() | 32'h1, "STATUS.SRC_REFUSED");
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_SRC_REFUSED]) fail("IRQ_SRC_REFUSED not set");
    wr(REG_STATUS, 32'h1);
    wr(REG_CTRL, 32'h2);
    rd_check(REG_STATUS, status_reset(), "no refusal without a source change");
    for (int s = 0; s < STREAMS; s++) wr(REG_STREAM0 + 20'(s) * STREAM_STRIDE + S_CTRL, 32'h0);
    wr(REG_CTRL, 32'h3);
    rd_check(REG_CTRL, 32'h3, "CTRL source accepted");
    if (source !== 1'b1 || backpressure !== 1'b1) fail("CTRL outputs after accepted change");

    // Interrupts: enable, level output, W1C
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, 32'h3FFF);
    clocks(2);
    if (irq !== 1'b0) fail("o_irq high with no status");
    @(negedge clk);
    irq_overrun = 1'b1;
    @(negedge clk);
    irq_overrun = 1'b0;
    clocks(2);
    if (irq !== 1'b1) fail("o_irq low with IRQ_OVERRUN enabled");
    wr(REG_IRQ_ENABLE, 32'h3FF7);
    clocks(2);
    if (irq !== 1'b0) fail("o_irq high with IRQ_OVERRUN masked");
    rd_check(REG_IRQ_STATUS, 32'h8, "IRQ_STATUS overrun");
    wr(REG_IRQ_STATUS, 32'h8, 2'b00, 4'h2);
    rd_check(REG_IRQ_STATUS, 32'h8, "IRQ_STATUS clear needs the byte strobe");
    wr(REG_IRQ_STATUS, 32'h8);
    rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");

    // Gap, refusal and overrun flags
    @(negedge clk);
    gap_pulse   = STREAMS'(1 << (STREAMS - 1));
    cmd_refused = 1'b1;
    @(negedge clk);
    gap_pulse   = '0;
    cmd_refused = 1'b0;
    rd_check(REG_STATUS, status_reset() | 32'h4 | (32'h10 << (STREAMS - 1)), "STATUS gap and refusal");
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_STREAM_GAP] || !data[IRQ_CMD_ERROR]) fail("gap or command IRQ not set");
    wr(REG_STATUS, 32'hFFFF_FFFF);
    rd_check(REG_STATUS, status_reset(), "STATUS cleared");

    @(negedge clk);
    overrun_pulse                = '0;
    overrun_pulse[CHANNELS-1]    = 1'b1;
    overrun_pulse[0]             = 1'b1;
    @(negedge clk);
    overrun_pulse = '0;
    rd_check(REG_OVERRUN0, 32'h1 | ((CHANNELS - 1 < 32) ? (32'h1 << (CHANNELS - 1)) : 32'h0),
             "OVERRUN0");
    rd_check(REG_OVERRUN0 + 20'(4 * ((CHANNELS - 1) / 32)),
             (32'h1 << ((CHANNELS - 1) % 32)) | (((CHANNELS - 1) / 32 == 0) ? 32'h1 : 32'h0),
             "OVERRUN last word");
    wr(REG_OVERRUN0, 32'h1);
    rd_check(REG_OVERRUN0, ((CHANNELS - 1 < 32) ? (32'h1 << (CHANNELS - 1)) : 32'h0),
             "OVERRUN0 after W1C");

    // Time base settings and utilization clear
    wr(REG_TB_CTRL, 32'h1);
    wr(REG_TICK_PERIOD, 32'h0008_0000);
    wr(REG_TICK_PHASE_LO, 32'h8765_4320);
    wr(REG_TICK_PHASE_HI, 32'h0000_ABCD);
    if (!tick_cfg.enable || tick_cfg.period != 32'h0008_0000
        || tick_cfg.phase != 48'hABCD_8765_4320) begin
      fail("o_tick_cfg does not follow the registers");
    end
    fork
      wr(REG_UTIL_CTRL, 32'h1);
      begin
        int seen;
        seen = 0;
        repeat (20) begin
          @(posedge clk);
          #1;
          if (util_clear) seen++;
        end
        if (seen != 1) fail($sformatf("o_util_clear pulsed %0d times", seen));
      end
    join
  endtask

  // Code memory window
  task automatic test_codemem();
    logic [63:0] words[8];
    logic [13:0] addrs[8];
    logic [31:0] data;
    for (int i = 0; i < 8; i++) begin
      words[i] = {$urandom(), $urandom()};
      addrs[i] = (i == 0) ? 14'd0 : (i == 1) ? 14'h3FFF : 14'($urandom());
      wr(REG_CODEMEM + 20'(8 * addrs[i]), words[i][31:0]);
      wr(REG_CODEMEM + 20'(8 * addrs[i]) + 20'h4, words[i][63:32]);
      if (!cm_mem.exists(addrs[i]) || cm_mem[addrs[i]] !== words[i]) begin
        fail($sformatf("code memory word %h not written", addrs[i]));
      end
    end
    if (cm_writes != 8) fail($sformatf("%0d code memory writes for 8 words", cm_writes));
    for (int i = 7; i >= 0; i--) begin
      rd_check(REG_CODEMEM + 20'(8 * addrs[i]) + 20'h4, words[i][63:32], "code memory high");
      rd_check(REG_CODEMEM + 20'(8 * addrs[i]), words[i][31:0], "code memory low");
    end

    // The held low half survives reads and other writes
    wr(REG_CODEMEM + 20'h8, 32'hCAFE_0001);
    rd(REG_CODEMEM, data);
    check32("code memory word 0 low", data, words[0][31:0]);
    wr(REG_SHADOW0, 32'h0);
    wr(REG_CODEMEM + 20'hC, 32'hCAFE_0002);
    rd_check(REG_CODEMEM + 20'h8, 32'hCAFE_0001, "buffered low half");
    rd_check(REG_CODEMEM + 20'hC, 32'hCAFE_0002, "high half");
  endtask

  // Two rings under random bus delays, write-back on, consumer moving CI
  task automatic test_dma_stream();
    logic [31:0] pi;
    logic [31:0] data;
    int          reads;
    longint unsigned t_start;
    u_mem.aw_ready_pct = 60;
    u_mem.w_ready_pct  = 70;
    u_mem.b_delay_max  = 12;
    u_mem.b_valid_pct  = 70;
    src_gap_pct        = 30;
    ring_setup(0, 40'h12_3456_7000, 6, 40'h55_0000_0008, 1'b1);
    ring_setup(1, 40'hAB_0000_1240, 5, 40'h55_0000_0010, 1'b1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    produce(0, 20);
    produce(1, 5);
    produce(2, 24);

    // PI sampled through the register never runs ahead of the responses
    reads = 0;
    while (src_q[0].size() + src_q[2].size() != 0 || reads < 10) begin
      t_start = cycle;
      rd(ring_reg(0, R_PI), pi);
      if (pi > 32'(count_record_ok(0, cycle))) fail($sformatf("PI %0d ahead of responses", pi));
      if (pi < 32'(count_record_ok(0, t_start - 1))) begin
        fail($sformatf("PI %0d behind responses", pi));
      end
      reads++;
    end
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b1);
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_MEAS] || !data[IRQ_SYM]) fail("IRQ_MEAS or IRQ_SYM not set");
    if (data[IRQ_RING_DROP] || data[IRQ_RING_ERROR]) fail("unexpected drop or error interrupt");
    if (!data[IRQ_MARKER]) fail("IRQ_MARKER not set after markers were written");

    // Second round after the host consumed everything
    set_ci(0, m_issue[0]);
    set_ci(1, m_issue[1]);
    produce(0, 30);
    produce(1, 3);
    produce(2, 30);
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b1);

    // Slow responses fill the eight outstanding slots
    memory_prompt(2);
    set_ci(0, m_issue[0]);
    set_ci(1, m_issue[1]);
    produce(0, 20, REC_MEAS);
    produce(2, 20);
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b1);
    check32("most bursts outstanding", u_mem.max_outstanding, 8);
  endtask

  // Strict alternation while both rings have backlog
  task automatic test_dma_alternate();
    int last_ring;
    int ring;
    int count;
    ring_setup(0, 40'h00_1000_0000, 8, 40'h0, 1'b0);
    ring_setup(1, 40'h00_2000_0000, 8, 40'h0, 1'b0);
    u_mem.aw_ready_pct = 0;
    u_mem.w_ready_pct  = 100;
    u_mem.b_delay_max  = 2;
    src_gap_pct        = 0;
    produce(0, 12, REC_MEAS);
    produce(2, 12);
    clocks(10);
    u_mem.aw_ready_pct = 100;
    drain();
    last_ring = -1;
    count     = 0;
    foreach (u_mem.log_q[i]) begin
      ring = in_ring(0, u_mem.log_q[i].addr) ? 0 : 1;
      if (count < 20 && ring == last_ring) begin
        fail($sformatf("burst %0d: ring %0d served twice in a row", i, ring));
      end
      last_ring = ring;
      count++;
    end
    check_ring(0, 1'b0);
    check_ring(1, 1'b0);
  endtask

  // Full and disabled rings drop and count, then recover
  task automatic test_dma_full();
    logic [31:0] data;
    u_mem.aw_ready_pct = 80;
    u_mem.w_ready_pct  = 80;
    u_mem.b_delay_max  = 6;
    src_gap_pct        = 10;
    ring_setup(0, 40'h80_0000_0000, 3, 40'h80_1000_0000, 1'b1);
    ring_setup(1, 40'h80_0001_0000, 1, 40'h80_1000_0008, 1'b0);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    produce(0, 13);
    produce(2, 5);
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b0);
    if (m_drops[0] != 5 || m_drops[1] != 3) fail("model drop count");
    rd_check(ring_reg(0, R_STATUS), 32'h2, "R_STATUS full");
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_RING_DROP]) fail("IRQ_RING_DROP not set");

    // Consumer frees part of the ring, writing resumes at the right slot
    set_ci(0, 5);
    set_ci(1, 2);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "R_STATUS not full");
    produce(0, 7);
    produce(2, 4);
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b0);

    // Disabled ring drops everything
    wr(ring_reg(1, R_CTRL), 32'h0);
    m_enable[1] = 1'b0;
    produce(2, 4);
    drain();
    check_ring(1, 1'b0);
  endtask

  // Error response halts the ring, later records drop, re-enable recovers
  task automatic test_dma_error();
    logic [31:0] data;
    logic [31:0] drops;
    logic [39:0] bad;
    int          written;
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct  = 70;
    u_mem.b_delay_max  = 10;
    src_gap_pct        = 0;
    ring_setup(0, 40'h40_0000_0000, 4, 40'h40_0100_0000, 1'b1);
    ring_setup(1, 40'h40_0002_0000, 4, 40'h40_0100_0008, 1'b1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    bad = 40'h40_0000_0000 + 40'(64 * 5);
    u_mem.error_map[bad] = 2'b10;
    model_on = 1'b0;
    produce(0, 12, REC_MEAS);
    produce(2, 12);
    drain();

    // Ring 0 stops at the record prior the bad one
    rd_check(ring_reg(0, R_PI), 5, "PI stays at the last good record");
    rd_check(ring_reg(0, R_STATUS), 32'h9, "R_STATUS halted with SLVERR");
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_RING_ERROR]) fail("IRQ_RING_ERROR not set");
    written = 0;
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].beats == 8 && in_ring(0, u_mem.log_q[i].addr)) written++;
      if (u_mem.log_q[i].beats == 1 && u_mem.log_q[i].addr == m_wb[0]
          && u_mem.log_q[i].data[0][31:0] > 5) begin
        fail("write-back past the halt");
      end
    end
    rd(ring_reg(0, R_DROPS), drops);
    check32("every record written or dropped", drops + 32'(written), 12);

    // The other ring is unaffected
    rd_check(ring_reg(1, R_PI), 12, "symbol ring PI");
    rd_check(ring_reg(1, R_STATUS), 32'h0, "symbol ring status");

    // Records for a halted ring are dropped
    produce(0, 3, REC_MEAS);
    drain();
    rd_check(ring_reg(0, R_DROPS), drops + 3, "drops on a halted ring");
    rd_check(ring_reg(0, R_PI), 5, "PI unchanged while halted");

    // Re-enable clears the halt and restarts at slot zero
    u_mem.error_map.delete();
    u_mem.clear_log();
    m_expect[0].delete();
    m_drops[0] = drops + 3;
    model_on   = 1'b1;
    ring_setup(0, 40'h40_0000_0000, 4, 40'h40_0100_0000, 1'b1);
    rd_check(ring_reg(0, R_STATUS), 32'h8, "halt cleared, last error kept");
    rd_check(ring_reg(0, R_PI), 0, "PI zero after enable");
    produce(0, 6, REC_MEAS);
    drain();
    check_ring(0, 1'b1);

    // A DECERR on a write-back halts the ring as well
    u_mem.error_map[m_wb[0]] = 2'b11;
    model_on = 1'b0;
    produce(0, 1, REC_MEAS);
    drain();
    rd_check(ring_reg(0, R_STATUS), 32'hD, "halted by a write-back error");
    model_on = 1'b1;
    u_mem.error_map.delete();
  endtask

  // Core reset in mid-traffic, then an access in the first clock after it
  task automatic test_reset_traffic();
    logic [31:0] data;
    logic [ 1:0] resp;

    u_mem.aw_ready_pct = 50;
    u_mem.w_ready_pct  = 50;
    u_mem.b_delay_max  = 8;
    src_gap_pct        = 0;
    cmd_ready_pct      = 0;
    ring_setup(0, 40'h01_0000_0000, 6, 40'h01_1000_0000, 1'b1);
    ring_setup(1, 40'h01_0001_0000, 6, 40'h01_1000_0008, 1'b1);
    wr(REG_CMD, 32'h0000_0002);
    produce(0, 30);
    produce(2, 30);
    fork
      begin
        for (int i = 0; i < 5; i++) wr(REG_SHADOW0 + 20'(4 * i), $urandom());
      end
      begin
        clocks(60 + $urandom_range(40, 0));
        rst_n = 1'b0;
      end
    join_any
    wait (!rst_n);
    clocks(1);
    disable fork;
    drive_idle_inputs();
    for (int s = 0; s < 3; s++) src_q[s].delete();
    clocks(4);
    if (axil_bvalid || axil_rvalid) fail("AXI4-Lite response valid in reset");

    // Release reset with a write already waiting on both channels
    axil_awaddr  = REG_SHADOW0 + 20'h8;
    axil_wdata   = 32'h600D_F00D;
    axil_wstrb   = 4'hF;
    axil_awvalid = 1'b1;
    axil_wvalid  = 1'b1;
    rst_n        = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      m_enable[r] = 1'b0;
      m_issue[r]  = 0;
      m_drops[r]  = 0;
      m_expect[r].delete();
    end
    u_mem.clear_log();
    cmd_log.delete();
    begin
      bit aw_done;
      bit w_done;
      aw_done = 1'b0;
      w_done  = 1'b0;
      while (!(aw_done && w_done)) begin
        #1;
        if (axil_awvalid && axil_awready) aw_done = 1'b1;
        if (axil_wvalid && axil_wready) w_done = 1'b1;
        @(negedge clk);
        axil_awvalid = !aw_done;
        axil_wvalid  = !w_done;
      end
      axil_bready = 1'b1;
      #1;
      while (!axil_bvalid) begin
        @(negedge clk);
        #1;
      end
      check32("first write after reset response", 32'(axil_bresp), 0);
      @(negedge clk);
      axil_bready = 1'b0;
    end
    rd_check(REG_SHADOW0 + 20'h8, 32'h600D_F00D, "first write after reset");
    rd_check(REG_SHADOW0, 0, "shadow reset");
    rd_check(REG_CMDQ_STATUS, 32'h100, "queue empty after reset");
    rd_check(ring_reg(0, R_PI), 0, "PI after reset");
    rd_check(ring_reg(0, R_CTRL), 0, "ring disabled after reset");
    rd_check(REG_CTRL, 32'h2, "CTRL after reset");
    if (cmd_valid) fail("command valid after reset");

    // A read in the first clock after a second reset
    read_at_release(REG_ID, data, resp);
    check32("first read after reset", data, ID_VALUE);
    check32("first read after reset response", 32'(resp), 0);

    // Traffic resumes after reset
    u_mem.aw_ready_pct = 80;
    cmd_ready_pct      = 100;
    ring_setup(0, 40'h01_0000_0000, 6, 40'h01_1000_0000, 1'b1);
    produce(0, 10);
    drain();
    check_ring(0, 1'b1);
  endtask

  // Acquisition register window: one request per access, response passed on
  task automatic test_acq_window();
    logic [19:0] addr;
    logic [31:0] data;
    logic [31:0] value;
    logic [1:0]  resp;
    logic [3:0]  strb;
    for (int n = 0; n < 60; n++) begin
      acq_log.delete();
      addr = REG_ACQ_WIN + 20'(4 * $urandom_range(1023));
      if (n == 0) addr = REG_ACQ_WIN;
      if (n == 1) addr = REG_ACQ_WIN + 20'h0E04;
      if (n == 2) addr = REG_ACQ_WIN + 20'h0F08;
      if (n == 3) addr = REG_ACQ_WIN + 20'h0FFC;
      addr[1:0] = 2'($urandom());
      if ($urandom_range(1) != 0) begin
        value = $urandom();
        strb  = 4'($urandom_range(15, 1));
        axil_write(addr, value, strb, resp, $urandom_range(2), $urandom_range(2));
        check32($sformatf("acq write response at %h", addr), 32'(resp),
                32'(acq_resp_of(addr[11:8])));
        if (acq_log.size() != 1) begin
          fail($sformatf("%0d acquisition requests for one write", acq_log.size()));
        end else begin
          if (!acq_log[0].write || acq_log[0].addr != {addr[11:2], 2'b00}
              || acq_log[0].wdata != value || acq_log[0].wstrb != strb) begin
            fail($sformatf("acquisition write request at %h does not match", addr));
          end
        end
      end else begin
        axil_read(addr, data, resp);
        check32($sformatf("acq read response at %h", addr), 32'(resp),
                32'(acq_resp_of(addr[11:8])));
        check32($sformatf("acq read data at %h", addr), data, acq_data_of({addr[11:2], 2'b00}));
        if (acq_log.size() != 1) begin
          fail($sformatf("%0d acquisition requests for one read", acq_log.size()));
        end else if (acq_log[0].write || acq_log[0].addr != {addr[11:2], 2'b00}) begin
          fail($sformatf("acquisition read request at %h does not match", addr));
        end
      end
    end

    // Neighbours of the window are not passed on
    acq_log.delete();
    rd(20'h00FFC, data, 2'b11);
    rd(20'h02000, data, 2'b11);
    wr(20'h02000, 32'h1, 2'b11);
    if (acq_log.size() != 0) fail("access outside the window reached the acquisition port");
  endtask

  // Interrupt sources added with blanking, histograms, 1PPS and acquisition
  task automatic test_irq_sources();
    logic [31:0] data;
    int          bits[5];
    bits = '{IRQ_ACQ, IRQ_HIST, IRQ_PPS, IRQ_LOSS_OF_LOCK, IRQ_HIST};
    wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS clear");
    wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd_check(REG_IRQ_ENABLE, 32'h3FFF, "IRQ_ENABLE holds bits 13:0");
    foreach (bits[k]) begin
      @(negedge clk);
      case (k)
        0: acq_irq_event = 1'b1;
        1: hist_done[0] = 1'b1;
        2: pps_issued = 1'b1;
        3: lol_event = 1'b1;
        default: hist_done[STREAMS-1] = 1'b1;
      endcase
      @(negedge clk);
      drive_idle_inputs();
      clocks(2);
      rd_check(REG_IRQ_STATUS, 32'h1 << bits[k], $sformatf("IRQ_STATUS after source %0d", k));
      if (irq !== 1'b1) fail($sformatf("o_irq low after source %0d", k));
      wr(REG_IRQ_STATUS, 32'h1 << bits[k]);
      rd_check(REG_IRQ_STATUS, 32'h0, $sformatf("IRQ_STATUS cleared after source %0d", k));
    end

    // A missed 1PPS target sets PPS_STATUS.MISSED and no interrupt
    @(negedge clk);
    pps_missed = 1'b1;
    @(negedge clk);
    pps_missed = 1'b0;
    rd(REG_PPS_STATUS, data);
    if (!data[PPS_STATUS_MISSED]) fail("PPS_STATUS.MISSED not set");
    rd_check(REG_IRQ_STATUS, 32'h0, "no interrupt for a missed target");
    wr(REG_PPS_STATUS, 32'h1 << PPS_STATUS_MISSED, 2'b00, 4'h3);
    rd(REG_PPS_STATUS, data);
    if (!data[PPS_STATUS_MISSED]) fail("PPS_STATUS.MISSED cleared without its byte strobe");
    wr(REG_PPS_STATUS, 32'h1 << PPS_STATUS_MISSED);
    rd_check(REG_PPS_STATUS, {16'd0, pps_count}, "PPS_STATUS after W1C");

    // Records on the acquisition ring no longer raise IRQ_ACQ
    ring_setup(2, 40'h03_0000_0000, 4, 40'h03_1000_0000, 1'b1);
    @(negedge clk);
    acq_rec       = {8{64'h1234_5678_9ABC_DEF0}};
    acq_rec_valid = 1'b1;
    #1;
    while (!acq_rec_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    acq_rec_valid = 1'b0;
    drain();
    rd_check(ring_reg(2, R_PI), 32'd1, "acquisition ring PI");
    rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after an acquisition record");
  endtask

  // Blanking, histogram and 1PPS settings and their rules
  task automatic test_fe_regs();
    logic [19:0] sb;
    logic [19:0] bb;
    logic [19:0] hb;
    logic [31:0] value;
    for (int s = 0; s < STREAMS; s++) begin
      sb = REG_STREAM0 + 20'(s) * STREAM_STRIDE;
      bb = REG_BLANK0 + 20'(s) * BLANK_STRIDE;
      hb = REG_HIST0 + 20'(s) * HIST_STRIDE;
      wr(bb + B_CTRL, 32'h0000_0A01);
      wr(bb + B_EXT, 32'h1234_0007);
      wr(hb + H_CTRL, 32'h00C8_0001);
      if (blank_cfg[s] != '{enable: 1'b1, threshold: 4'hA, pre: 4'h7, post: 16'h1234}) begin
        fail($sformatf("o_blank_cfg[%0d] does not follow the registers", s));
      end
      if (hist_cfg[s] != '{enable: 1'b1, length: 16'd200}) begin
        fail($sformatf("o_hist_cfg[%0d] does not follow the registers", s));
      end

      // ENABLE frozen while the stream is enabled, THRESHOLD still written
      wr(sb + S_CTRL, 32'h1);
      wr(bb + B_CTRL, 32'h0000_0300);
      rd_check(bb + B_CTRL, 32'h0000_0301, "BLANK_CTRL.ENABLE frozen while the stream runs");
      wr(sb + S_CTRL, 32'h0);
      wr(bb + B_CTRL, 32'h0000_0300);
      rd_check(bb + B_CTRL, 32'h0000_0300, "BLANK_CTRL.ENABLE written with the stream stopped");
      if (blank_cfg[s].enable) fail("o_blank_cfg enable after clearing");
    end

    // 1PPS settings, and PPS_INDEX_HI captured by reading PPS_INDEX_LO
    wr(REG_PPS_PERIOD, 32'd81_840_000);
    wr(REG_PPS_WIDTH, 32'hFF12_3456);
    wr(REG_PPS_PHASE_LO, 32'h8765_4320);
    wr(REG_PPS_PHASE_HI, 32'hFFFF_0123);
    wr(REG_PPS_CTRL, 32'h1);
    if (pps_cfg != '{enable: 1'b1, phase: 48'h0123_8765_4320, period: 32'd81_840_000,
                     width: 24'h12_3456}) begin
      fail("o_pps_cfg does not follow the registers");
    end
    rd_check(REG_PPS_INDEX_HI, 32'h0, "PPS_INDEX_HI before a capture");
    rd_check(REG_PPS_INDEX_LO, pps_index[31:0], "PPS_INDEX_LO");
    value     = {16'd0, pps_index[47:32]};
    pps_index = 48'({$urandom(), $urandom()});
    rd_check(REG_PPS_INDEX_HI, value, "PPS_INDEX_HI captured");
  endtask

  // ---------------------------------------------------------------------------
  // Review corners
  // ---------------------------------------------------------------------------
  // The clock in which the register file starts a write of this address. The
  // write request follows one clock later.
  function automatic bit write_starting(logic [19:0] addr);
    return u_dut.u_axil.start_write && (u_dut.u_axil.aw_addr_r[19:2] == addr[19:2])
        && (addr[1:0] == 2'b00);
  endfunction

  function automatic bit write_request(logic [19:0] addr);
    return u_dut.req_valid && u_dut.req_write && (u_dut.req_addr[19:2] == addr[19:2])
        && (addr[1:0] == 2'b00);
  endfunction

  // Event inputs by number
  task automatic set_source(int src, logic value);
    case (src)
      0: irq_overrun = value;
      1: acq_irq_event = value;
      2: gap_pulse[STREAMS-1] = value;
      3: cmd_refused = value;
      4: irq_readback = value;
      5: hist_done[0] = value;
      6: pps_issued = value;
      7: lol_event = value;
      8: overrun_pulse[CHANNELS-1] = value;
      default: pps_missed = value;
    endcase
  endtask

  task automatic pulse_source(int src);
    @(negedge clk);
    set_source(src, 1'b1);
    @(negedge clk);
    set_source(src, 1'b0);
  endtask

  task automatic clear_all_status();
    wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(REG_STATUS, 32'hFFFF_FFFF);
    for (int w = 0; w < 4; w++) wr(REG_OVERRUN0 + 20'(4 * w), 32'hFFFF_FFFF);
    wr(REG_PPS_STATUS, 32'hFFFF_FFFF);
  endtask

  // One event against a write-one-to-clear of its bit. The clear takes
  // effect LATENCY clocks after the write starts, and the event is sampled
  // STEP clocks from that clock.
  task automatic clear_race(string what, int src, logic [19:0] addr, int bit_index, int latency,
                            int step);
    logic [31:0] data;
    bit          seen;
    clear_all_status();
    pulse_source(src);
    clocks(2);
    rd(addr, data);
    if (!data[bit_index]) fail($sformatf("%s: bit %0d not set by its event", what, bit_index));
    seen = 1'b0;
    fork
      wr(addr, 32'h1 << bit_index);
      begin
        do begin
          @(negedge clk);
          #2;
        end while (!write_starting(addr));
        for (int k = 0; k <= latency + 2; k++) begin
          if (k != 0) begin
            @(negedge clk);
            #2;
          end
          set_source(src, k == latency + step);
          if (k == latency) begin
            seen = (latency == 1) ? write_request(addr) : u_dut.irq_clear[bit_index];
          end
        end
        set_source(src, 1'b0);
      end
    join
    if (!seen) fail($sformatf("%s: clear not applied %0d clocks after the write started", what,
                              latency));
    clocks(2);
    rd(addr, data);
    if (data[bit_index] !== (step >= 0)) begin
      fail($sformatf("%s: event %0d clocks from the clear leaves the bit %0d", what, step,
                     data[bit_index]));
    end
    if (addr == REG_IRQ_STATUS && irq !== (step >= 0)) begin
      fail($sformatf("%s: o_irq %0d after event at step %0d", what, irq, step));
    end
  endtask

  // A set and a write-one-to-clear in the same clock leave the bit set
  task automatic test_irq_clear_race();
    int          irq_bits[8];
    logic [19:0] overrun_addr;
    irq_bits = '{IRQ_OVERRUN, IRQ_ACQ, IRQ_STREAM_GAP, IRQ_CMD_ERROR, IRQ_READBACK, IRQ_HIST, IRQ_PPS,
                 IRQ_LOSS_OF_LOCK};
    overrun_addr = REG_OVERRUN0 + 20'(4 * ((CHANNELS - 1) / 32));
    wr(REG_IRQ_ENABLE, 32'h3FFF);
    for (int step = -1; step <= 1; step++) begin
      for (int src = 0; src < 8; src++) begin
        clear_race($sformatf("IRQ_STATUS bit %0d", irq_bits[src]), src, REG_IRQ_STATUS,
                   irq_bits[src], 2, step);
      end
      clear_race("STATUS.GAP", 2, REG_STATUS, STATUS_GAP0 + STREAMS - 1, 1, step);
      clear_race("STATUS.CMD_REFUSED", 3, REG_STATUS, 2, 1, step);
      clear_race("OVERRUN", 8, overrun_addr, (CHANNELS - 1) % 32, 1, step);
      clear_race("PPS_STATUS.MISSED", 9, REG_PPS_STATUS, PPS_STATUS_MISSED, 1, step);
    end
  endtask

  // A CMD write that meets eight entries gets SLVERR even when the head
  // leaves in the clock in which the write is decided
  task automatic test_cmdq_full_pop();
    cmd_t        exp_q[$];
    cmd_t        e;
    logic [31:0] data;
    bit          popped;
    cmd_ready_pct = 0;
    clocks(4);
    e.start_at_block = 1'b0;
    e.op             = CMD_STOP;
    for (int n = 0; n < CMDQ_DEPTH; n++) begin
      e.shadow    = '0;
      e.shadow[0] = 32'(n + 1);
      e.channel   = ch_t'(n + 1);
      wr(REG_SHADOW0, e.shadow[0]);
      wr(REG_CMD, {16'd0, 1'b0, e.channel, 4'd0, 4'(CMD_STOP)});
      exp_q.push_back(e);
    end
    rd_check(REG_CMDQ_STATUS, 32'd8, "CMDQ_STATUS full");
    wr(REG_SHADOW0, 32'hBAD0_0000);

    popped = 1'b0;
    fork
      wr(REG_CMD, {16'd0, 1'b0, 7'd100, 4'd0, 4'(CMD_STOP)}, 2'b10);
      begin
        do begin
          @(negedge clk);
          #2;
        end while (!write_starting(REG_CMD));
        cmd_ready_pct = 100;
        @(negedge clk);
        #2;
        popped = write_request(REG_CMD) && cmd_valid && cmd_ready;
        cmd_ready_pct = 0;
      end
    join
    if (!popped) fail("head did not leave in the clock of the CMD write");
    clocks(4);
    if (cmd_log.size() != 1) fail($sformatf("%0d commands left the queue, expected 1", cmd_log.size()));
    rd_check(REG_STATUS, status_reset() | 32'h2, "STATUS.CMDQ_FULL");
    rd(REG_IRQ_STATUS, data);
    if (!data[IRQ_CMD_ERROR]) fail("IRQ_CMD_ERROR not set");
    rd_check(REG_CMDQ_STATUS, 32'd7, "CMDQ_STATUS after the head left");

    // The next write finds seven entries and is queued
    e.shadow    = '0;
    e.shadow[0] = 32'hBAD0_0000;
    e.channel   = 7'd101;
    wr(REG_CMD, {16'd0, 1'b0, e.channel, 4'd0, 4'(CMD_STOP)});
    exp_q.push_back(e);
    rd_check(REG_CMDQ_STATUS, 32'd8, "CMDQ_STATUS full again");
    cmd_ready_pct = 100;
    clocks(60);
    if (cmd_log.size() != exp_q.size()) begin
      fail($sformatf("%0d commands left the queue, expected %0d", cmd_log.size(), exp_q.size()));
    end
    foreach (cmd_log[i]) begin
      if (i < exp_q.size() && cmd_log[i] !== exp_q[i]) begin
        fail($sformatf("command %0d: channel %0d shadow0 %h, expected channel %0d shadow0 %h", i,
                       cmd_log[i].channel, cmd_log[i].shadow[0], exp_q[i].channel,
                       exp_q[i].shadow[0]));
      end
    end
    rd_check(REG_CMDQ_STATUS, 32'h100, "CMDQ_STATUS empty");
  endtask

  // Each AXI4 channel held back for 300 clocks, then every channel toggled
  task automatic test_dma_backpressure();
    int unsigned aw_start;
    int unsigned w_start;
    logic [31:0] pi[2];
    src_gap_pct        = 0;
    memory_prompt(100);
    ring_setup(0, 40'h21_0000_0000, 7, 40'h21_1000_0000, 1'b1);
    ring_setup(1, 40'h21_0001_0000, 7, 40'h21_1000_0008, 1'b1);

    // AW held: the data of one burst may go ahead of its address, no more
    u_mem.aw_ready_pct = 0;
    aw_start = aw_count;
    w_start  = w_count;
    produce(0, 6, REC_MEAS);
    produce(2, 6);
    clocks(300);
    if (aw_count != aw_start) fail("AW handshake while AWREADY was low");
    if (w_count - w_start != 8) begin
      fail($sformatf("%0d W beats ahead of a held address, expected 8", w_count - w_start));
    end
    if (!axi_awvalid) fail("AWVALID dropped while AWREADY was held low");
    u_mem.aw_ready_pct = 100;
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b1);

    // W held: the address of one burst may go ahead of its data, no more
    u_mem.w_ready_pct = 0;
    aw_start = aw_count;
    w_start  = w_count;
    produce(0, 6, REC_MEAS);
    produce(2, 6);
    clocks(300);
    if (aw_count - aw_start != 1) begin
      fail($sformatf("%0d addresses ahead of held data, expected 1", aw_count - aw_start));
    end
    if (w_count != w_start) fail("W handshake while WREADY was low");
    if (!axi_wvalid) fail("WVALID dropped while WREADY was held low");
    u_mem.w_ready_pct = 100;
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b1);

    // B held: eight bursts go out, then nothing, and no PI moves
    rd(ring_reg(0, R_PI), pi[0]);
    rd(ring_reg(1, R_PI), pi[1]);
    u_mem.b_valid_pct = 0;
    aw_start = aw_count;
    produce(0, 10, REC_MEAS);
    produce(2, 10);
    clocks(300);
    if (aw_count - aw_start != 8) begin
      fail($sformatf("%0d bursts issued without responses, expected 8", aw_count - aw_start));
    end
    rd_check(ring_reg(0, R_PI), pi[0], "ring 0 PI while responses are held");
    rd_check(ring_reg(1, R_PI), pi[1], "ring 1 PI while responses are held");
    u_mem.b_valid_pct = 100;
    drain();
    check_ring(0, 1'b1);
    check_ring(1, 1'b1);

    // AWREADY and WREADY on alternate clocks, a response every other clock
    u_mem.aw_toggle = 1'b1;
    u_mem.w_toggle  = 1'b1;
    u_mem.b_toggle  = 1'b1;
    produce(0, 24, REC_MEAS);
    produce(2, 24);
    drain();
    u_mem.aw_toggle = 1'b0;
    u_mem.w_toggle  = 1'b0;
    u_mem.b_toggle  = 1'b0;
    check_ring(0, 1'b1);
    check_ring(1, 1'b1);
  endtask

  // B and R held for 100 clocks with the next accesses waiting, then toggled
  task automatic test_axil_backpressure();
    logic [19:0] addr;
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] value;
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] held_resp;
    logic [31:0] held_data;
    bit          aw_open;
    bit          w_open;
    bit          ar_open;
    int          b_seen;
    int          r_seen;
    int          held;
    int          order[$];
    addr   = REG_SHADOW0 + 20'h18;
    first  = $urandom();
    second = ~first;

    // First write accepted, its response then held
    aw_open = 1'b1;
    w_open  = 1'b1;
    ar_open = 1'b0;
    b_seen  = 0;
    r_seen  = 0;
    held    = 0;
    while (b_seen + r_seen < 3) begin
      @(negedge clk);
      if (b_seen == 0 && held == 10) begin
        // A read and a second write of the same word wait behind the response
        ar_open      = 1'b1;
        aw_open      = 1'b1;
        w_open       = 1'b1;
        axil_araddr  = addr;
      end
      axil_awaddr  = addr;
      axil_wdata   = (b_seen == 0 && held < 10) ? first : second;
      axil_wstrb   = 4'hF;
      axil_awvalid = aw_open;
      axil_wvalid  = w_open;
      axil_arvalid = ar_open;
      axil_bready  = (b_seen != 0) || (held >= 100);
      axil_rready  = 1'b1;
      #1;
      if (axil_bvalid && b_seen == 0) begin
        if (held == 0) held_resp = axil_bresp;
        else if (axil_bresp !== held_resp) fail("BRESP changed while BREADY was low");
        held++;
      end
      if (axil_awvalid && axil_awready) aw_open = 1'b0;
      if (axil_wvalid && axil_wready) w_open = 1'b0;
      if (axil_arvalid && axil_arready) ar_open = 1'b0;
      if (axil_bvalid && axil_bready) begin
        b_seen++;
        order.push_back(0);
        if (axil_bresp !== 2'b00) fail($sformatf("write %0d answered %0d", b_seen, axil_bresp));
      end
      if (axil_rvalid && axil_rready) begin
        r_seen++;
        order.push_back(1);
        data = axil_rdata;
      end
    end
    @(negedge clk);
    axil_bready = 1'b0;
    axil_rready = 1'b0;
    if (held < 100) fail($sformatf("BVALID held for %0d clocks only", held));
    if (order.size() != 3 || order[1] != 0) fail("the waiting write was not served before the read");
    check32("read behind the held response", data, second);

    // Read response held for 100 clocks
    ar_open     = 1'b1;
    axil_araddr = addr;
    held        = 0;
    r_seen      = 0;
    while (r_seen == 0) begin
      @(negedge clk);
      axil_arvalid = ar_open;
      axil_rready  = (held >= 100);
      #1;
      if (axil_arvalid && axil_arready) ar_open = 1'b0;
      if (axil_rvalid) begin
        if (held == 0) begin
          held_resp = axil_rresp;
          held_data = axil_rdata;
        end else if (axil_rresp !== held_resp || axil_rdata !== held_data) begin
          fail("R changed while RREADY was low");
        end
        held++;
      end
      if (axil_rvalid && axil_rready) r_seen = 1;
    end
    @(negedge clk);
    axil_rready = 1'b0;
    check32("held read data", held_data, second);

    // BREADY and RREADY on alternate clocks
    resp_toggle = 1'b1;
    for (int n = 0; n < 16; n++) begin
      value = $urandom();
      axil_write(REG_SHADOW0 + 20'(4 * (n % 4)), value, 4'hF, resp, n % 3, n % 2);
      check32("write response with toggled BREADY", 32'(resp), 0);
      rd_check(REG_SHADOW0 + 20'(4 * (n % 4)), value, "read with toggled RREADY");
    end
    resp_toggle = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reads beside half a write
  // ---------------------------------------------------------------------------
  localparam int AXIL_WAIT_LIMIT = 200;

  // Offers AW alone (use_aw) or W alone until the slave takes it
  task automatic offer_half(input bit use_aw, input logic [19:0] addr, input logic [31:0] data,
                            output bit taken);
    taken = 1'b0;
    for (int n = 0; n < AXIL_WAIT_LIMIT && !taken; n++) begin
      @(negedge clk);
      axil_awaddr  = addr;
      axil_wdata   = data;
      axil_wstrb   = 4'hF;
      axil_awvalid = use_aw;
      axil_wvalid  = !use_aw;
      #1;
      if (use_aw ? axil_awready : axil_wready) taken = 1'b1;
    end
    @(negedge clk);
    if (use_aw) axil_awvalid = 1'b0;
    else axil_wvalid = 1'b0;
  endtask

  // Read with RREADY at resp_ready_pct, given up after AXIL_WAIT_LIMIT clocks
  task automatic read_within(input logic [19:0] addr, output logic [31:0] data,
                             output logic [1:0] resp, output bit done);
    bit ar_done;
    ar_done = 1'b0;
    done    = 1'b0;
    for (int n = 0; n < AXIL_WAIT_LIMIT && !done; n++) begin
      @(negedge clk);
      axil_araddr  = addr;
      axil_arvalid = !ar_done;
      axil_rready  = ar_done && ($urandom_range(99, 0) < resp_ready_pct);
      #1;
      if (axil_bvalid) fail("BVALID while only half of the write was taken");
      if (axil_arvalid && axil_arready) ar_done = 1'b1;
      if (axil_rvalid && axil_rready) begin
        done = 1'b1;
        data = axil_rdata;
        resp = axil_rresp;
      end
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_rready  = 1'b0;
  endtask

  // Offers the missing half and takes the response with BREADY at resp_ready_pct
  task automatic complete_half(input bit use_aw, input logic [19:0] addr, input logic [31:0] data,
                               output logic [1:0] resp, output bit done);
    bit taken;
    taken = 1'b0;
    done  = 1'b0;
    for (int n = 0; n < AXIL_WAIT_LIMIT && !done; n++) begin
      @(negedge clk);
      axil_awaddr  = addr;
      axil_wdata   = data;
      axil_wstrb   = 4'hF;
      axil_awvalid = use_aw && !taken;
      axil_wvalid  = !use_aw && !taken;
      axil_bready  = taken && ($urandom_range(99, 0) < resp_ready_pct);
      #1;
      if (axil_rvalid) fail("RVALID while a write was served");
      if ((axil_awvalid && axil_awready) || (axil_wvalid && axil_wready)) taken = 1'b1;
      if (axil_bvalid && axil_bready) begin
        done = 1'b1;
        resp = axil_bresp;
      end
    end
    @(negedge clk);
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    axil_bready  = 1'b0;
  endtask

  // One half of a write taken, reads served beside it, then the other half.
  // On odd trials the first read address is offered in the clock of the half.
  task automatic test_axil_half(input bit aw_first);
    string       half;
    string       rest;
    logic [19:0] addr;
    logic [19:0] read_addr[3];
    logic [31:0] read_value[3];
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          taken;
    bit          done;
    half           = aw_first ? "AW" : "W";
    rest           = aw_first ? "W" : "AW";
    resp_ready_pct = 30;
    cmd_ready_pct  = 0;
    for (int trial = 0; trial < 6; trial++) begin
      // Trial 5 writes a command, which must not reach the queue early
      addr      = (trial == 5) ? REG_CMD : REG_SHADOW0 + 20'(4 * trial);
      new_value = (trial == 5) ? {24'd0, 8'h05} : $urandom();
      old_value = ~new_value;
      if (trial != 5) wr(addr, old_value);
      read_addr[0]  = (trial == 5) ? REG_CMDQ_STATUS : addr;
      read_value[0] = (trial == 5) ? 32'h100 : old_value;
      read_addr[1]  = REG_ID;
      read_value[1] = ID_VALUE;
      read_addr[2]  = read_addr[0];
      read_value[2] = read_value[0];

      if (trial % 2 == 1) begin
        fork
          offer_half(aw_first, addr, new_value, taken);
          read_within(read_addr[0], data, resp, done);
        join
      end else begin
        offer_half(aw_first, addr, new_value, taken);
        if (taken) begin
          clocks(5);
          if (axil_bvalid) fail($sformatf("write answered with only %s taken", half));
        end
        read_within(read_addr[0], data, resp, done);
      end
      if (!taken) begin
        fail($sformatf("trial %0d: %s alone not taken", trial, half));
        return;
      end
      for (int k = 0; k < 3; k++) begin
        if (k > 0) read_within(read_addr[k], data, resp, done);
        if (!done) begin
          fail($sformatf("trial %0d: read %0d not served with only %s of a write taken", trial, k,
                         half));
          return;
        end
        check32($sformatf("trial %0d read %0d response", trial, k), 32'(resp), 0);
        check32($sformatf("trial %0d read %0d beside %s", trial, k, half), data, read_value[k]);
      end
      if (trial == 5 && cmd_log.size() != 0) fail("command left the queue before its data");

      complete_half(!aw_first, addr, new_value, resp, done);
      if (!done) begin
        fail($sformatf("trial %0d: write not answered after %s", trial, rest));
        return;
      end
      check32($sformatf("trial %0d write response", trial), 32'(resp), 0);
      if (trial == 5) begin
        rd_check(REG_CMDQ_STATUS, 32'd1, "CMDQ_STATUS after the command");
        cmd_ready_pct = 100;
        clocks(10);
        if (cmd_log.size() != 1 || cmd_log[0].op != CMD_READBACK) fail("command not queued once");
      end else begin
        rd_check(addr, new_value, $sformatf("trial %0d value after the write", trial));
      end
    end
    resp_ready_pct = 100;
    cmd_ready_pct  = 100;
  endtask

  // ---------------------------------------------------------------------------
  // Writes and reads ready together
  // ---------------------------------------------------------------------------
  // A writer and a reader run side by side on SHADOW0 to SHADOW7, with B and R
  // back-pressure. In dependent writes the second half waits for a read that
  // completes after the first half was taken.
  localparam int STREAM_WRITES = 160;
  localparam int STREAM_READS  = 160;

  logic [31:0] stream_model[8];
  int          stream_reads_done;
  bit          stream_writes_done;
  bit          stream_aw_got;
  bit          stream_w_got;
  int          stream_half_reads;
  int          stream_same_clock;
  int          stream_read_waits;
  int          stream_write_waits;
  longint      stream_progress;

  task automatic stream_writer();
    for (int i = 0; i < STREAM_WRITES; i++) begin
      logic [ 2:0] word;
      logic [31:0] value;
      int          mode;
      int          gap;
      int          since;
      int          reads_at;
      bit          aw_done;
      bit          w_done;
      bit          b_done;
      bit          w_first;
      bit          second;
      word    = 3'($urandom_range(7, 0));
      value   = $urandom();
      mode    = $urandom_range(4, 0);
      gap     = $urandom_range(3, 0);
      w_first = (mode == 2 || mode == 4);
      since   = 0;
      aw_done = 1'b0;
      w_done  = 1'b0;
      b_done  = 1'b0;
      while (!b_done) begin
        @(negedge clk);
        if (w_first ? w_done : aw_done) since++;
        case (mode)
          0:       second = 1'b1;
          1, 2:    second = since > gap;
          default: second = (w_first ? w_done : aw_done) && stream_reads_done > reads_at;
        endcase
        axil_awaddr  = REG_SHADOW0 + 20'(4 * word);
        axil_wdata   = value;
        axil_wstrb   = 4'hF;
        axil_awvalid = !aw_done && (!w_first || second);
        axil_wvalid  = !w_done && (w_first || mode == 0 || second);
        axil_bready  = aw_done && w_done && ($urandom_range(99, 0) < resp_ready_pct);
        #1;
        if (!aw_done && !w_done) reads_at = stream_reads_done;
        if (axil_awvalid && axil_awready) aw_done = 1'b1;
        if (axil_wvalid && axil_wready) w_done = 1'b1;
        if (axil_bvalid && axil_bready) begin
          b_done = 1'b1;
          check32($sformatf("stream write %0d response", i), 32'(axil_bresp), 0);
          stream_model[word] = value;
        end
      end
    end
    @(negedge clk);
    axil_awvalid       = 1'b0;
    axil_wvalid        = 1'b0;
    axil_bready        = 1'b0;
    stream_writes_done = 1'b1;
  endtask

  task automatic stream_reader();
    int issued;
    issued = 0;
    while (issued < STREAM_READS || !stream_writes_done) begin
      logic [2:0] word;
      bit         ar_done;
      bit         r_done;
      word    = 3'($urandom_range(7, 0));
      ar_done = 1'b0;
      r_done  = 1'b0;
      clocks($urandom_range(2, 0));
      while (!r_done) begin
        @(negedge clk);
        axil_araddr  = REG_SHADOW0 + 20'(4 * word);
        axil_arvalid = !ar_done;
        axil_rready  = ar_done && ($urandom_range(99, 0) < resp_ready_pct);
        #1;
        if (axil_arvalid && axil_arready) ar_done = 1'b1;
        if (axil_rvalid && axil_rready) begin
          r_done = 1'b1;
          check32($sformatf("stream read %0d response", issued), 32'(axil_rresp), 0);
          check32($sformatf("stream read %0d of SHADOW%0d", issued, word), axil_rdata,
                  stream_model[word]);
          if (stream_aw_got != stream_w_got) stream_half_reads++;
          stream_reads_done++;
        end
      end
      issued++;
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_rready  = 1'b0;
  endtask

  // Service order seen at the port. A whole write waits for at most one read
  // and a taken read for at most one write, and a write made whole in the
  // clock that a read address is taken is answered first.
  task automatic stream_watch();
    bit whole;
    bit read_open;
    bit write_owed;
    int reads_seen;
    int writes_seen;
    whole       = 1'b0;
    read_open   = 1'b0;
    write_owed  = 1'b0;
    reads_seen  = 0;
    writes_seen = 0;
    forever begin
      @(posedge clk);
      if ((axil_awvalid && axil_awready) || (axil_wvalid && axil_wready)
          || (axil_arvalid && axil_arready) || (axil_bvalid && axil_bready)
          || (axil_rvalid && axil_rready)) begin
        stream_progress = longint'(cycle);
      end
      if (axil_bvalid && axil_bready) begin
        if (reads_seen > 1) fail($sformatf("a whole write waited for %0d reads", reads_seen));
        if (reads_seen > 0) stream_write_waits++;
        if (read_open) writes_seen++;
        whole         = 1'b0;
        write_owed    = 1'b0;
        stream_aw_got = 1'b0;
        stream_w_got  = 1'b0;
      end
      if (axil_rvalid && axil_rready) begin
        if (write_owed) fail("a read passed a write made whole in the clock of its address");
        if (writes_seen > 1) fail($sformatf("a read waited for %0d writes", writes_seen));
        if (writes_seen > 0) stream_read_waits++;
        if (whole) reads_seen++;
        read_open = 1'b0;
      end
      if (axil_awvalid && axil_awready) stream_aw_got = 1'b1;
      if (axil_wvalid && axil_wready) stream_w_got = 1'b1;
      if (axil_arvalid && axil_arready) begin
        read_open   = 1'b1;
        writes_seen = 0;
      end
      if (!whole && stream_aw_got && stream_w_got) begin
        whole      = 1'b1;
        reads_seen = 0;
        if (axil_arvalid && axil_arready) begin
          write_owed = 1'b1;
          stream_same_clock++;
        end
      end
    end
  endtask

  task automatic test_axil_stream();
    bit stalled;
    for (int w = 0; w < 8; w++) begin
      stream_model[w] = $urandom();
      wr(REG_SHADOW0 + 20'(4 * w), stream_model[w]);
    end
    resp_ready_pct     = 40;
    stream_reads_done  = 0;
    stream_writes_done = 1'b0;
    stream_aw_got      = 1'b0;
    stream_w_got       = 1'b0;
    stream_half_reads  = 0;
    stream_same_clock  = 0;
    stream_read_waits  = 0;
    stream_write_waits = 0;
    stream_progress    = longint'(cycle);
    stalled            = 1'b0;
    fork
      begin
        fork
          stream_writer();
          stream_reader();
        join
      end
      stream_watch();
      begin
        while (longint'(cycle) - stream_progress < 1000) @(negedge clk);
        stalled = 1'b1;
      end
    join_any
    disable fork;
    if (stalled) begin
      fail($sformatf("no AXI4-Lite handshake for 1000 clocks after %0d reads", stream_reads_done));
      return;
    end
    resp_ready_pct = 100;
    $display("stream: %0d reads, %0d beside half a write, %0d reads and %0d writes waited, %0d same-clock",
             stream_reads_done, stream_half_reads, stream_read_waits, stream_write_waits,
             stream_same_clock);
    if (stream_half_reads == 0) fail("no read was served beside half a write");
    if (stream_read_waits == 0 || stream_write_waits == 0) begin
      fail("no read or no write waited for the other kind");
    end
    if (stream_same_clock == 0) fail("no write was made whole in the clock of a read address");
    for (int w = 0; w < 8; w++) begin
      rd_check(REG_SHADOW0 + 20'(4 * w), stream_model[w], $sformatf("SHADOW%0d after the stream", w));
    end
  endtask

  // Indices preloaded just below 2^32 by force and release, because reaching
  // them through records would take 2^32 records
  task automatic preload_ring0(logic [31:0] value);
    set_ci(0, value);
    @(negedge clk);
    $assertoff(0, u_dut.u_dma.g_ring[0].u_ring);
    force u_dut.u_dma.g_ring[0].u_ring.issue_r = value;
    force u_dut.u_dma.g_ring[0].u_ring.pi_r = value;
    @(negedge clk);
    release u_dut.u_dma.g_ring[0].u_ring.issue_r;
    release u_dut.u_dma.g_ring[0].u_ring.pi_r;
    clocks(2);
    $asserton(0, u_dut.u_dma.g_ring[0].u_ring);
    m_issue[0] = value;
  endtask

  // Full and slot order of a two-record ring across the 32-bit index wrap
  task automatic test_ring_wrap();
    logic [31:0] last_wb;
    int          wb_count;
    int          k;
    u_mem.aw_ready_pct = 80;
    u_mem.w_ready_pct  = 80;
    u_mem.b_delay_max  = 4;
    src_gap_pct        = 0;
    ring_setup(0, 40'h44_0000_0000, 1, 40'h44_1000_0000, 1'b1);
    preload_ring0(32'hFFFF_FFFE);
    rd_check(ring_reg(0, R_PI), 32'hFFFF_FFFE, "PI preloaded");
    rd_check(ring_reg(0, R_STATUS), 32'h0, "R_STATUS empty before the wrap");

    // Records FFFFFFFE and FFFFFFFF fill the ring, the third is dropped
    produce(0, 3, REC_MEAS);
    drain();
    rd_check(ring_reg(0, R_PI), 32'h0, "PI wrapped to zero");
    rd_check(ring_reg(0, R_STATUS), 32'h2, "full at PI - CI = 2 across the wrap");
    rd_check(ring_reg(0, R_DROPS), 32'd1, "drop at full across the wrap");

    // CI across the wrap frees one slot, then both
    set_ci(0, 32'hFFFF_FFFF);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "not full after CI moved by one");
    produce(0, 2, REC_MEAS);
    drain();
    rd_check(ring_reg(0, R_PI), 32'h1, "PI after the wrap");
    rd_check(ring_reg(0, R_STATUS), 32'h2, "full again");
    set_ci(0, 32'h1);
    produce(0, 2, REC_MEAS);
    drain();
    rd_check(ring_reg(0, R_PI), 32'h3, "PI after the ring emptied");
    rd_check(ring_reg(0, R_DROPS), 32'd2, "drops");
    if (m_drops[0] != 2 || m_expect[0].size() != 5) fail("model counts");

    // Slot p mod 2 for every record, in order, and write-backs that never
    // step back modulo 2^32
    k        = 0;
    wb_count = 0;
    last_wb  = 32'hFFFF_FFFE;
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].beats == 8) begin
        if (k >= m_expect[0].size()) begin
          fail($sformatf("unexpected record at %h", u_mem.log_q[i].addr));
        end else if (u_mem.log_q[i].addr !== m_expect[0][k].addr
                     || u_mem.log_q[i].data !== m_expect[0][k].rec) begin
          fail($sformatf("record %0d at %h, expected %h", k, u_mem.log_q[i].addr,
                         m_expect[0][k].addr));
        end
        k++;
      end else if (u_mem.log_q[i].addr == m_wb[0]) begin
        if (u_mem.log_q[i].data[0][31:0] - last_wb > 32'd2) begin
          fail($sformatf("write-back %h after %h", u_mem.log_q[i].data[0][31:0], last_wb));
        end
        last_wb = u_mem.log_q[i].data[0][31:0];
        wb_count++;
      end
    end
    if (k != 5) fail($sformatf("%0d records written, expected 5", k));
    if (wb_count == 0) fail("no write-back");
    check32("last write-back", last_wb, 32'h3);
  endtask

  // The write-back owed for records answered before a halt is still written
  task automatic test_dma_halt_writeback();
    logic [39:0] base;
    logic [31:0] last_wb;
    int          wb_count;
    base               = 40'h31_0000_0000;
    memory_prompt(0);
    src_gap_pct        = 0;
    ring_setup(0, base, 4, 40'h31_1000_0000, 1'b1);
    ring_setup(1, 40'h31_0001_0000, 4, 40'h0, 1'b0);
    u_mem.error_map[base+40'(64*3)] = 2'b10;
    model_on = 1'b0;

    // Four records on the bus, answered only later, the fourth with SLVERR
    produce(0, 4, REC_MEAS);
    while (u_mem.log_q.size() < 4) @(negedge clk);

    // A symbol record holds the address channel while the responses arrive,
    // so nothing can be issued before the halt
    u_mem.aw_ready_pct = 0;
    produce(2, 1);
    while (!axi_awvalid) @(negedge clk);
    u_mem.b_valid_pct = 100;
    clocks(40);
    u_mem.aw_ready_pct = 100;
    drain();

    rd_check(ring_reg(0, R_PI), 32'd3, "PI at the last good record");
    rd_check(ring_reg(0, R_STATUS), 32'h9, "R_STATUS halted with SLVERR");
    wb_count = 0;
    last_wb  = '0;
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].beats == 1 && u_mem.log_q[i].addr == m_wb[0]) begin
        last_wb = u_mem.log_q[i].data[0][31:0];
        wb_count++;
      end
    end
    if (wb_count == 0) fail("PI 3 never written back, no write-back after the halt");
    else check32("last write-back", last_wb, 32'd3);
    u_mem.error_map.delete();
    model_on = 1'b1;
  endtask

  // One-clock core reset in the middle of a W burst, and with eight bursts
  // waiting for responses
  task automatic reset_one_clock();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    #1;
    if (axi_awvalid || axi_wvalid) fail("AWVALID or WVALID high after a reset clock");
    if (axil_awready || axil_wready || axil_arready) fail("AXI4-Lite ready high after a reset clock");
    if (axil_bvalid || axil_rvalid) fail("AXI4-Lite response valid after a reset clock");
    if (cmd_valid || irq) fail("command or interrupt output high after a reset clock");
    #1;
    rst_n = 1'b1;
    drive_idle_inputs();
    for (int s = 0; s < 3; s++) src_q[s].delete();
    for (int r = 0; r < RINGS; r++) begin
      m_enable[r] = 1'b0;
      m_issue[r]  = 0;
      m_ci[r]     = 0;
      m_drops[r]  = 0;
      m_expect[r].delete();
    end
    u_mem.clear_log();
  endtask

  task automatic test_reset_mid_burst();
    int unsigned w_start;
    int unsigned aw_start;
    src_gap_pct        = 0;
    u_mem.aw_ready_pct = 100;
    u_mem.w_toggle     = 1'b1;
    u_mem.b_delay_max  = 2;
    ring_setup(0, 40'h52_0000_0000, 6, 40'h52_1000_0000, 1'b1);
    wr(REG_IRQ_ENABLE, 32'h3FFF);
    produce(0, 4, REC_MEAS);
    w_start = w_count;
    while (w_count - w_start < 3) @(negedge clk);
    reset_one_clock();
    u_mem.w_toggle = 1'b0;
    rd_check(ring_reg(0, R_CTRL), 32'h0, "ring disabled after reset");
    rd_check(ring_reg(0, R_PI), 32'h0, "PI after reset");
    rd_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");

    // Fresh bursts after the reset, whole and in order
    ring_setup(0, 40'h52_0000_0000, 6, 40'h52_1000_0000, 1'b1);
    produce(0, 6, REC_MEAS);
    drain();
    check_ring(0, 1'b1);

    // Eight bursts waiting for responses at reset: the count starts again
    u_mem.b_valid_pct = 0;
    aw_start = aw_count;
    produce(0, 12, REC_MEAS);
    clocks(200);
    if (aw_count - aw_start != 8) fail($sformatf("%0d bursts before reset", aw_count - aw_start));
    reset_one_clock();
    ring_setup(0, 40'h52_0000_0000, 6, 40'h52_1000_0000, 1'b1);
    aw_start = aw_count;
    produce(0, 12, REC_MEAS);
    clocks(200);
    if (aw_count - aw_start != 8) begin
      fail($sformatf("%0d bursts outstanding after reset, expected 8", aw_count - aw_start));
    end
    u_mem.b_valid_pct = 100;
    drain();
    check_ring(0, 1'b1);
  endtask


  // ---------------------------------------------------------------------------
  // Drain of a disabled ring
  // ---------------------------------------------------------------------------
  localparam logic [31:0] IDLE_BIT = 32'd1 << R_STATUS_IDLE;
  localparam int          DRAIN_READS = 400;

  function automatic int ring0_bursts(bit unanswered, int beats);
    int n;
    n = 0;
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].beats == beats
          && (beats == 1 ? u_mem.log_q[i].addr == m_wb[0] : in_ring(0, u_mem.log_q[i].addr))
          && (!unanswered || u_mem.log_q[i].b_cycle == 0)) begin
        n++;
      end
    end
    return n;
  endfunction

  // Polls R_STATUS of ring 0 until IDLE reads 1, then checks the rise against
  // the bus: one clock after the last response of the ring, with every burst
  // of the ring answered and none issued since
  task automatic poll_drain(string what, int min_low);
    logic [31:0]     status;
    int unsigned     rises;
    int              low;
    longint unsigned start;
    longint unsigned last_low_start;
    rises          = drain_rises;
    low            = 0;
    last_low_start = 0;
    status         = '0;
    while (!status[R_STATUS_IDLE] && low < DRAIN_READS) begin
      start = cycle;
      rd(ring_reg(0, R_STATUS), status);
      if (!status[R_STATUS_IDLE]) begin
        low++;
        last_low_start = start;
      end
    end
    if (!status[R_STATUS_IDLE]) begin
      fail($sformatf("%s: IDLE still 0 after %0d reads", what, low));
      return;
    end
    $display("%s: IDLE read 0 %0d times, rose at clock %0d, last response of the ring at %0d", what,
             low, drain_rise, drain_last_b);
    if (low < min_low) fail($sformatf("%s: IDLE read 0 only %0d times", what, low));
    if (drain_rises != rises + 1) fail($sformatf("%s: IDLE rose %0d times", what, drain_rises - rises));
    if (drain_rise != drain_last_b + 2) begin
      fail($sformatf("%s: IDLE rose at %0d, last response of the ring at %0d", what, drain_rise,
                     drain_last_b));
    end
    if (last_low_start > drain_rise) fail($sformatf("%s: IDLE read 0 after it rose", what));
    if (ring0_bursts(1'b1, 8) + ring0_bursts(1'b1, 1) != 0) fail($sformatf("%s: burst unanswered", what));
    if (drain_last_aw >= drain_rise) fail($sformatf("%s: burst issued at %0d", what, drain_last_aw));
  endtask

  // Nothing of ring 0 reaches the bus while more records are offered
  task automatic hold_drained(string what, int records);
    int              bursts;
    int unsigned     falls;
    longint unsigned last_aw;
    bursts  = ring0_bursts(1'b0, 8) + ring0_bursts(1'b0, 1);
    falls   = drain_falls;
    last_aw = drain_last_aw;
    produce(0, records, REC_MEAS);
    clocks(400);
    if (ring0_bursts(1'b0, 8) + ring0_bursts(1'b0, 1) != bursts || drain_last_aw != last_aw) begin
      fail($sformatf("%s: ring 0 wrote after IDLE was set", what));
    end
    if (drain_falls != falls) fail($sformatf("%s: IDLE fell while the ring was disabled", what));
  endtask

  // Memory that takes every address and data beat at once and answers with
  // the given chance per clock
  task automatic memory_prompt(int unsigned b_valid_pct);
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.b_delay_min  = 0;
    u_mem.b_delay_max  = 0;
    u_mem.b_valid_pct  = b_valid_pct;
  endtask

  // Disabled with seven records and a write-back outstanding, one record
  // held and slow responses
  task automatic test_dma_drain();
    logic [39:0] base;
    base               = 40'h61_0000_0000;
    memory_prompt(100);
    src_gap_pct        = 0;
    model_on           = 1'b0;
    ring_setup(0, base, 5, 40'h61_1000_0000, 1'b1);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "enabled and empty");

    // The first record is answered and its write-back held
    produce(0, 1, REC_MEAS);
    while (u_mem.log_q.size() == 0 || u_mem.log_q[0].b_cycle == 0) @(negedge clk);
    u_mem.b_valid_pct = 0;
    produce(0, 10, REC_MEAS);
    while (u_mem.outstanding < 8) @(negedge clk);
    clocks(20);
    check32("record bursts outstanding", 32'(ring0_bursts(1'b1, 8)), 7);
    check32("write-backs outstanding", 32'(ring0_bursts(1'b1, 1)), 1);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "enabled with bursts outstanding");

    wr(ring_reg(0, R_CTRL), 32'h0);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "disabled with bursts outstanding");
    u_mem.b_valid_pct = 4;
    poll_drain("slow responses", 5);

    // The held record is written after the disable and no write-back follows
    rd_check(ring_reg(0, R_STATUS), IDLE_BIT, "drained");
    rd_check(ring_reg(0, R_PI), 32'd9, "PI with the held record");
    rd_check(ring_reg(0, R_DROPS), 32'd2, "records dropped after the disable");
    check32("record bursts", 32'(ring0_bursts(1'b0, 8)), 9);
    check32("write-backs", 32'(ring0_bursts(1'b0, 1)), 1);
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].beats == 1 && u_mem.log_q[i].data[0] != 64'd1) begin
        fail($sformatf("write-back of %0d", u_mem.log_q[i].data[0]));
      end
    end
    hold_drained("slow responses", 4);
    rd_check(ring_reg(0, R_DROPS), 32'd6, "records dropped while drained");
    model_on = 1'b1;
  endtask

  // A halted ring stays enabled, and its ignored responses hold IDLE low
  // after the disable
  task automatic test_dma_drain_halt();
    logic [39:0] base;
    base               = 40'h62_0000_0000;
    memory_prompt(0);
    src_gap_pct        = 0;
    model_on           = 1'b0;
    ring_setup(0, base, 5, 40'h62_1000_0000, 1'b1);
    u_mem.error_map[base+40'(64*2)] = 2'b10;
    produce(0, 8, REC_MEAS);
    while (u_mem.outstanding < 8) @(negedge clk);

    // Responses up to the SLVERR, then held again
    u_mem.b_valid_pct = 100;
    while (u_mem.log_q[2].b_cycle == 0) @(negedge clk);
    u_mem.b_valid_pct = 0;
    clocks(20);
    if (ring0_bursts(1'b1, 8) < 4) fail("too few record bursts left outstanding after the halt");
    rd_check(ring_reg(0, R_STATUS), 32'h9, "halted and enabled");

    wr(ring_reg(0, R_CTRL), 32'h0);
    rd_check(ring_reg(0, R_STATUS), 32'h9, "halted, disabled, responses owed");
    u_mem.b_valid_pct = 4;
    poll_drain("halted ring", 3);
    rd_check(ring_reg(0, R_STATUS), 32'h9 | IDLE_BIT, "halted and drained");
    rd_check(ring_reg(0, R_PI), 32'd2, "PI at the last good record");
    hold_drained("halted ring", 3);
    u_mem.error_map.delete();
    model_on = 1'b1;
  endtask

  // Bursts of the run before a restart still count, and an enable clears
  // IDLE in the clock of the write
  task automatic test_dma_drain_restart();
    logic [39:0] base;
    int unsigned falls;
    base               = 40'h63_0000_0000;
    memory_prompt(0);
    src_gap_pct        = 0;
    model_on           = 1'b0;
    ring_setup(0, base, 4, 40'h0, 1'b0);
    produce(0, 4, REC_MEAS);
    while (u_mem.outstanding < 4) @(negedge clk);
    wr(ring_reg(0, R_CTRL), 32'h0);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "disabled with four bursts outstanding");
    wr(ring_reg(0, R_CTRL), 32'h1);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "enabled again with old bursts outstanding");
    wr(ring_reg(0, R_CTRL), 32'h0);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "disabled again with old bursts outstanding");
    u_mem.b_valid_pct = 10;
    poll_drain("old bursts", 1);
    rd_check(ring_reg(0, R_PI), 32'd0, "PI of the restarted run");

    // Enabled with nothing outstanding: IDLE falls with the write
    falls = drain_falls;
    wr(ring_reg(0, R_CTRL), 32'h1);
    if (drain_falls != falls + 1 || drain_idle) fail("IDLE not cleared by the enable");
    rd_check(ring_reg(0, R_STATUS), 32'h0, "enabled again and empty");
    u_mem.b_valid_pct = 100;
    produce(0, 3, REC_MEAS);
    drain();
    rd_check(ring_reg(0, R_PI), 32'd3, "PI after the restart");
    if (u_mem.log_q[u_mem.log_q.size()-1].addr != base + 40'(64 * 2)) fail("restart not at slot 2");

    // Disabled with nothing outstanding: IDLE rises with the write
    wr(ring_reg(0, R_CTRL), 32'h0);
    if (!drain_idle) fail("IDLE not set by a disable with nothing outstanding");
    rd_check(ring_reg(0, R_STATUS), IDLE_BIT, "disabled and empty");

    // A record held behind the symbol ring's waiting address, with no burst
    // of ring 0 outstanding, keeps IDLE low
    ring_setup(0, base, 4, 40'h0, 1'b0);
    ring_setup(1, 40'h63_0001_0000, 4, 40'h0, 1'b0);
    u_mem.aw_ready_pct = 0;
    produce(2, 1);
    while (!axi_awvalid) @(negedge clk);
    produce(0, 1, REC_MEAS);
    while (src_q[0].size() != 0 || src_valid[0]) @(negedge clk);
    clocks(10);
    wr(ring_reg(0, R_CTRL), 32'h0);
    rd_check(ring_reg(0, R_STATUS), 32'h0, "disabled with a record held");
    u_mem.aw_ready_pct = 100;
    poll_drain("held record", 1);
    rd_check(ring_reg(0, R_PI), 32'd1, "PI of the held record");
    model_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Halting response at every response latency
  // ---------------------------------------------------------------------------
  // Error records stream into ring 0 and the memory answers every burst after
  // a fixed latency. It takes every AW at once, so the logged AW cycle is the
  // edge at which AWVALID rose. Latencies 1 to 24 put the halting response at every
  // phase of the eight-beat issue slot, three times over. An AW of the ring
  // may rise at the edge that takes the response, never later, and every
  // record not issued by then is dropped and counted. Mode 0 halts on a
  // record without write-back, mode 1 on a record with write-back (the
  // write-back of the last good PI may follow), mode 2 on the first
  // write-back.
  localparam int HALT_RECORDS = 16;
  localparam int HALT_AT      = 3;

  task automatic test_dma_halt_latency();
    logic [39:0]     base;
    logic [39:0]     bad;
    longint unsigned halt_edge;
    int              written;
    int              late;
    int              good;
    base        = 40'h47_0000_0000;
    src_gap_pct = 0;
    model_on    = 1'b0;
    for (int mode = 0; mode < 3; mode++) begin
      for (int latency = 1; latency <= 24; latency++) begin
        reset_dut();
        clocks(2);
        memory_prompt(100);
        u_mem.b_delay_min = latency;
        u_mem.b_delay_max = latency;
        u_mem.error_map.delete();
        ring_setup(0, base, 6, 40'h47_1000_0000, mode != 0);
        bad = (mode == 2) ? m_wb[0] : base + 40'(64 * HALT_AT);
        u_mem.error_map[bad] = 2'b10;
        produce(1, HALT_RECORDS);
        drain();

        // Edge that took the halting response
        halt_edge = 0;
        foreach (u_mem.log_q[i]) begin
          if (halt_edge == 0 && u_mem.log_q[i].addr == bad && u_mem.log_q[i].resp != 2'b00) begin
            halt_edge = u_mem.log_q[i].b_cycle + 1;
          end
        end
        if (halt_edge <= 1) begin
          fail($sformatf("mode %0d latency %0d: halting response never taken", mode, latency));
          continue;
        end

        // Bursts of the ring against that edge
        written = 0;
        late    = 0;
        foreach (u_mem.log_q[i]) begin
          if (u_mem.log_q[i].beats == 8 && in_ring(0, u_mem.log_q[i].addr)) begin
            written++;
            if (u_mem.log_q[i].aw_cycle > halt_edge) begin
              late++;
              fail($sformatf("mode %0d latency %0d: record at %h issued at edge %0d, halt at %0d",
                             mode, latency, u_mem.log_q[i].addr, u_mem.log_q[i].aw_cycle,
                             halt_edge));
            end
          end else if (u_mem.log_q[i].beats == 1 && u_mem.log_q[i].addr == m_wb[0]) begin
            if (mode == 2 && u_mem.log_q[i].aw_cycle > halt_edge) begin
              fail($sformatf("mode %0d latency %0d: write-back issued at edge %0d, halt at %0d",
                             mode, latency, u_mem.log_q[i].aw_cycle, halt_edge));
            end
            if (mode == 1 && u_mem.log_q[i].data[0][31:0] > HALT_AT) begin
              fail($sformatf("mode 1 latency %0d: write-back past the halt", latency));
            end
          end
        end

        // Indices and counts
        good = (mode == 2) ? count_record_ok(0, halt_edge - 1) : HALT_AT;
        rd_check(ring_reg(0, R_PI), 32'(good), $sformatf("mode %0d latency %0d PI", mode, latency));
        rd_check(ring_reg(0, R_STATUS), 32'h9, $sformatf("mode %0d latency %0d halted", mode,
                                                           latency));
        rd_check(ring_reg(0, R_DROPS), 32'(HALT_RECORDS - written + late),
                 $sformatf("mode %0d latency %0d drops (%0d late)", mode, latency, late));
      end
    end
    u_mem.error_map.delete();
    memory_prompt(100);
    model_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    drive_idle_inputs();
    randomize_status_inputs();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "registers";
    reset_dut(8);
    clocks(2);
    case (test_name)
      "registers":       test_registers();
      "decode":          test_decode();
      "axil_order":      test_axil_order();
      "cmdq":            test_cmdq();
      "control":         test_control();
      "codemem":         test_codemem();
      "dma_stream":      test_dma_stream();
      "dma_alternate": test_dma_alternate();
      "dma_full":        test_dma_full();
      "dma_error":       test_dma_error();
      "reset_traffic":   test_reset_traffic();
      "acq_window":      test_acq_window();
      "irq_sources":     test_irq_sources();
      "fe_regs":         test_fe_regs();
      "overrun_clear":   test_overrun_clear();
      "irq_clear_race":  test_irq_clear_race();
      "cmdq_full_pop":   test_cmdq_full_pop();
      "dma_backpressure": test_dma_backpressure();
      "axil_backpressure": test_axil_backpressure();
      "axil_half_aw":    test_axil_half(1'b1);
      "axil_half_w":     test_axil_half(1'b0);
      "axil_stream":     test_axil_stream();
      "ring_wrap":       test_ring_wrap();
      "dma_halt_writeback": test_dma_halt_writeback();
      "dma_halt_latency": test_dma_halt_latency();
      "reset_mid_burst": test_reset_mid_burst();
      "dma_drain":       test_dma_drain();
      "dma_drain_halt":  test_dma_drain_halt();
      "dma_drain_restart": test_dma_drain_restart();
      "ident":           test_ident();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase
    clocks(10);
    errors += u_mem.errors;
    if (errors == 0) begin
      $display("PASS %s (CHANNELS=%0d STREAMS=%0d, %0d cycles)", test_name, CHANNELS, STREAMS,
               cycle);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
