// =============================================================================
// dgn_sched_err.sv : scheduler error record output
// =============================================================================

module dgn_sched_err
  import dgn_pkg::*;
  import dgn_sched_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_disp_push,
    input  err_info_t i_disp_info,
    output logic      o_disp_busy,
    input  logic      i_read_push,
    input  err_info_t i_read_info,
    output logic      o_read_busy,
    input  logic      i_cmd_push,
    input  err_info_t i_cmd_info,
    output logic      o_cmd_busy,
    output logic      o_err_valid,
    input  logic      i_err_ready,
    output rec_t      o_err
);

  // Each source owns one holding register and waits while it is full. The
  // output takes the dispatch overrun first, then the read overrun, then a
  // refused command.
  logic      disp_valid_r;
  logic      read_valid_r;
  logic      cmd_valid_r;
  err_info_t disp_r;
  err_info_t read_r;
  err_info_t cmd_r;
  logic      out_valid_r;
  rec_t      out_r;
  logic      take;

  assign take = !out_valid_r || i_err_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_valid_r <= 1'b0;
      read_valid_r <= 1'b0;
      cmd_valid_r  <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      if (take) begin
        out_valid_r <= disp_valid_r || read_valid_r || cmd_valid_r;
        if (disp_valid_r) begin
          disp_valid_r <= 1'b0;
        end else if (read_valid_r) begin
          read_valid_r <= 1'b0;
        end else begin
          cmd_valid_r <= 1'b0;
        end
      end
      if (i_disp_push) begin
        disp_valid_r <= 1'b1;
      end
      if (i_read_push) begin
        read_valid_r <= 1'b1;
      end
      if (i_cmd_push) begin
        cmd_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      if (disp_valid_r) begin
        out_r <= err_record(disp_r);
      end else if (read_valid_r) begin
        out_r <= err_record(read_r);
      end else if (cmd_valid_r) begin
        out_r <= err_record(cmd_r);
      end
    end
    if (i_disp_push) begin
      disp_r <= i_disp_info;
    end
    if (i_read_push) begin
      read_r <= i_read_info;
    end
    if (i_cmd_push) begin
      cmd_r <= i_cmd_info;
    end
  end

  assign o_disp_busy = disp_valid_r;
  assign o_read_busy = read_valid_r;
  assign o_cmd_busy  = cmd_valid_r;
  assign o_err_valid = out_valid_r;
  assign o_err       = out_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_push_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_disp_push && disp_valid_r) && !(i_read_push && read_valid_r) &&
      !(i_cmd_push && cmd_valid_r))
  else $error("dgn_sched_err: push into a full holding register");

  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ))
  else $error("dgn_sched_err: error record changed before it was taken");
`endif

endmodule
