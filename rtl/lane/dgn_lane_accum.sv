// =============================================================================
// dgn_lane_accum.sv : tap accumulators, dump split and lane event output
// =============================================================================

module dgn_lane_accum
  import dgn_pkg::*;
  import dgn_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_valid,
    input lane_part_t i_part,

    // Per-set constants
    input ch_t      [SETS-1:0]       i_channel,
    input session_t [SETS-1:0]       i_session,
    input gen_t     [SETS-1:0]       i_gen,
    input logic     [SETS-1:0][31:0] i_carr_rate,
    input logic     [SETS-1:0][31:0] i_code_rate,
    input logic     [SETS-1:0]       i_pair,

    // Accumulator load and save
    input  logic                      i_load,
    input  logic                      i_load_set,
    input  sum_t [TAPS-1:0]           i_load_sums,
    output sum_t [SETS-1:0][TAPS-1:0] o_sums,

    // Block bookkeeping
    output logic       o_last_done,
    output logic       o_last_set,
    output logic       o_pilot_dump,
    output logic       o_dump_set,
    output logic [1:0] o_drop_count,
    output logic       o_drop_set,

    // Events
    output logic   o_ev_valid,
    input  logic   i_ev_ready,
    output event_t o_ev,
    output logic   o_ev_pop,
    output logic   o_ev_pop_set
);

  localparam int STAGE = 3;

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  sum_t [SETS-1:0][TAPS-1:0] acc_r;
  sum_t [TAPS-1:0]           closing;
  sum_t [TAPS-1:0]           acc_next;
  logic                      set;

  assign set = i_part.set;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      logic dump;
      dump = (tap == TAP_AUX && i_pair[set]) ? i_part.ev.dump1 : i_part.ev.dump0;
      closing[tap].i = acc_r[set][tap].i + 32'(i_part.pre[tap][1]);
      closing[tap].q = acc_r[set][tap].q + 32'(i_part.pre[tap][0]);
      if (dump) begin
        acc_next[tap].i = 32'(i_part.post[tap][1]);
        acc_next[tap].q = 32'(i_part.post[tap][0]);
      end else begin
        acc_next[tap].i = acc_r[set][tap].i + 32'(i_part.full[tap][1]);
        acc_next[tap].q = acc_r[set][tap].q + 32'(i_part.full[tap][0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      acc_r[set] <= acc_next;
    end
    if (i_load) begin
      acc_r[i_load_set] <= i_load_sums;
    end
  end

  assign o_sums = acc_r;

  // ---------------------------------------------------------------------------
  // Event records
  // ---------------------------------------------------------------------------
  function automatic event_t make_event(input ev_kind_e kind, input lane_snap_t snap,
                                        input sidx_t sidx, input logic [15:0] tick_num,
                                        input logic partial, input logic [INTEG_W-1:0] periods,
                                        input sum_t [TAPS-1:0] sums, input logic owner);
    event_t record;
    record.kind        = kind;
    record.channel     = i_channel[owner];
    record.session     = i_session[owner];
    record.gen         = i_gen[owner];
    record.sidx        = sidx;
    record.tick_num    = tick_num;
    record.partial     = partial;
    record.periods     = periods;
    record.sums        = sums;
    record.carr_phase  = snap.carr[31:0];
    record.carr_cycles = snap.carr[63:32];
    record.carr_rate   = i_carr_rate[owner];
    record.code_frac   = snap.frac;
    record.code_rate   = i_code_rate[owner];
    record.chip_idx    = snap.chip;
    record.sec_idx     = snap.count.sec;
    record.integ_cnt   = snap.count.integ;
    record.epoch_cnt   = snap.count.epoch;
    return record;
  endfunction

  sum_t   [TAPS-1:0] pilot_sums;
  sum_t   [TAPS-1:0] data_sums;
  event_t            pilot_ev;
  event_t            data_ev;
  event_t            tick_ev;

  always_comb begin
    pilot_sums = closing;
    data_sums  = '0;
    if (i_pair[set]) begin
      pilot_sums[TAP_AUX] = '0;
      data_sums[TAP_AUX]  = closing[TAP_AUX];
    end
    pilot_ev = make_event(
      EV_DUMP,
      i_part.ev.dump_snap,
      i_part.ev.dump_sidx,
      16'd0,
      i_part.ev.partial[0],
      i_part.ev.periods[0],
      pilot_sums,
      set
    );
    data_ev = make_event(
      EV_DATA_DUMP,
      i_part.ev.dump_snap,
      i_part.ev.dump_sidx,
      16'd0,
      i_part.ev.partial[1],
      i_part.ev.periods[1],
      data_sums,
      set
    );
    tick_ev = make_event(EV_TICK, i_part.ev.tick_snap, i_part.ev.tick_sidx, i_part.ev.tick_num,
                         1'b0, '0, '0, set);
  end

  // ---------------------------------------------------------------------------
  // Sample order within the beat
  // ---------------------------------------------------------------------------
  lane_event_t [STAGE-1:0] list;
  logic        [STAGE-1:0] list_valid;
  lane_event_t [STAGE-1:0] packed_list;
  logic        [STAGE-1:0] packed_valid;
  logic        [      1:0] event_count;

  always_comb begin
    if (i_part.ev.tick_first) begin
      list[0] = '{set: set, ev: tick_ev};
      list[1] = '{set: set, ev: pilot_ev};
      list[2] = '{set: set, ev: data_ev};
      list_valid = {i_part.ev.dump1, i_part.ev.dump0, i_part.ev.tick};
    end else begin
      list[0] = '{set: set, ev: pilot_ev};
      list[1] = '{set: set, ev: data_ev};
      list[2] = '{set: set, ev: tick_ev};
      list_valid = {i_part.ev.tick, i_part.ev.dump1, i_part.ev.dump0};
    end
    event_count  = 2'(list_valid[0]) + 2'(list_valid[1]) + 2'(list_valid[2]);
    packed_list  = list;
    packed_valid = '0;
    begin
      int n;
      n = 0;
      for (int e = 0; e < STAGE; e++) begin
        if (list_valid[e]) begin
          packed_list[n]  = list[e];
          packed_valid[n] = 1'b1;
          n++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Staging, one event per clock into the FIFO
  // ---------------------------------------------------------------------------
  lane_event_t [STAGE-1:0] stage_r;
  logic        [STAGE-1:0] stage_valid_r;
  logic                    load_stage;
  logic                    fifo_ready;

  assign load_stage = i_valid && !i_part.discard && event_count != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else if (load_stage) begin
      stage_valid_r <= packed_valid;
    end else begin
      stage_valid_r <= stage_valid_r >> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_stage) begin
      stage_r <= packed_list;
    end else begin
      stage_r[STAGE-2:0] <= stage_r[STAGE-1:1];
    end
  end

  lane_event_t                         fifo_out;
  logic                                fifo_valid;

  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is tracked by the credits
  logic        [$clog2(EV_FIFO+2)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dgn_fifo #(
      .WIDTH  ($bits(lane_event_t)),
      .DEPTH  (EV_FIFO),
      .OUT_REG(1'b0)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(stage_valid_r[0]),
      .o_wr_ready(fifo_ready),
      .i_wr_data (stage_r[0]),
      .o_rd_valid(fifo_valid),
      .i_rd_ready(i_ev_ready),
      .o_rd_data (fifo_out),
      .o_count   (fifo_count)
  );

  assign o_ev_valid   = fifo_valid;
  assign o_ev         = fifo_out.ev;
  assign o_ev_pop     = fifo_valid && i_ev_ready;
  assign o_ev_pop_set = fifo_out.set;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  assign o_last_done  = i_valid && i_part.last;
  assign o_last_set   = set;
  assign o_pilot_dump = i_valid && !i_part.discard && i_part.ev.dump0;
  assign o_dump_set   = set;
  assign o_drop_count = (i_valid && i_part.discard) ? event_count : '0;
  assign o_drop_set   = set;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_stage |-> stage_valid_r == '0)
  else $error("dgn_lane_accum: events of two beats meet in the staging");

  a_fifo_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r[0] |-> fifo_ready)
  else $error("dgn_lane_accum: event FIFO full despite credits");

  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ))
  else $error("dgn_lane_accum: event changed while waiting");

  a_load_idle_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && i_valid |-> i_load_set != set)
  else $error("dgn_lane_accum: sums loaded under a running beat of the set");
`endif

endmodule
