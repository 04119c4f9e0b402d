// =============================================================================
// dgn_host_cmwin.sv : code memory window on the register bus
// =============================================================================

module dgn_host_cmwin
  import dgn_pkg::*;
  import dgn_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Window access, one at a time
    input  logic                  i_req_valid,
    input  logic                  i_req_write,
    input  logic [CODEMEM_AW-1:0] i_req_word,
    input  logic                  i_req_high,
    input  logic [          31:0] i_req_wdata,
    input  logic [           3:0] i_req_wstrb,
    output logic                  o_rsp_valid,
    output logic [           1:0] o_rsp_resp,
    output logic [          31:0] o_rsp_rdata,

    // Code memory host port
    output logic                  o_cm_valid,
    input  logic                  i_cm_ready,
    output logic                  o_cm_we,
    output logic [CODEMEM_AW-1:0] o_cm_addr,
    output logic [CODEMEM_DW-1:0] o_cm_wdata,
    input  logic                  i_cm_rvalid,
    input  logic [CODEMEM_DW-1:0] i_cm_rdata
);

  typedef enum logic [1:0] {
    CM_IDLE = 2'd0,
    CM_REQ  = 2'd1,
    CM_WAIT = 2'd2
  } cm_state_e;

  cm_state_e                  state_r;
  logic                       valid_r;
  logic                       we_r;
  logic      [CODEMEM_AW-1:0] addr_r;
  logic      [CODEMEM_DW-1:0] wdata_r;
  logic                       high_r;
  logic      [          31:0] low_r;
  logic                       rsp_valid_r;
  logic      [           1:0] rsp_resp_r;
  logic      [          31:0] rsp_rdata_r;

  logic                       full_strobe;
  logic                       start;
  logic                       local_done;
  logic                       write_done;
  logic                       read_done;

  // ---------------------------------------------------------------------------
  // Access sequence
  // ---------------------------------------------------------------------------
  // A low half only fills the buffer. A high half writes the buffered word,
  // and a read of either half fetches the whole word.
  assign full_strobe = &i_req_wstrb;
  assign start       = i_req_valid & (~i_req_write | (full_strobe & i_req_high));
  assign local_done  = i_req_valid & i_req_write & ~start;
  assign write_done  = (state_r == CM_REQ) & i_cm_ready & we_r;
  assign read_done   = (state_r == CM_WAIT) & i_cm_rvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CM_IDLE;
      valid_r <= 1'b0;
      low_r   <= '0;
    end else begin
      case (state_r)
        CM_IDLE: begin
          if (start) begin
            state_r <= CM_REQ;
            valid_r <= 1'b1;
          end
        end
        CM_REQ: begin
          if (i_cm_ready) begin
            valid_r <= 1'b0;
            state_r <= we_r ? CM_IDLE : CM_WAIT;
          end
        end
        CM_WAIT: begin
          if (i_cm_rvalid) state_r <= CM_IDLE;
        end
        default: state_r <= CM_IDLE;
      endcase
      if (local_done && full_strobe) low_r <= i_req_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      we_r    <= i_req_write;
      addr_r  <= i_req_word;
      wdata_r <= {i_req_wdata, low_r};
      high_r  <= i_req_high;
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_resp_r  <= AXI_RESP_OKAY;
      rsp_rdata_r <= '0;
    end else begin
      rsp_valid_r <= local_done | write_done | read_done;
      if (local_done) begin
        rsp_resp_r  <= full_strobe ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
        rsp_rdata_r <= '0;
      end else if (write_done) begin
        rsp_resp_r  <= AXI_RESP_OKAY;
        rsp_rdata_r <= '0;
      end else if (read_done) begin
        rsp_resp_r  <= AXI_RESP_OKAY;
        rsp_rdata_r <= high_r ? i_cm_rdata[63:32] : i_cm_rdata[31:0];
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_resp  = rsp_resp_r;
  assign o_rsp_rdata = rsp_rdata_r;

  assign o_cm_valid  = valid_r;
  assign o_cm_we     = we_r;
  assign o_cm_addr   = addr_r;
  assign o_cm_wdata  = wdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cm_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cm_valid && !i_cm_ready |=> o_cm_valid && $stable(
      {o_cm_we, o_cm_addr, o_cm_wdata}
  ));
  a_cm_rvalid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cm_rvalid |-> state_r == CM_WAIT);
  a_request_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid |-> state_r == CM_IDLE && !rsp_valid_r);
  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {local_done, write_done, read_done}
  ));
`endif

endmodule
