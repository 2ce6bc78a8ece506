// Core side of the register bridge: performs each TCK request once on the register bus.
module cmb_bridge_core
  import cmb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_tck_req,
    input  logic                  i_tck_write,
    input  logic [REG_ADDR_W-1:0] i_tck_addr,
    input  logic [REG_DATA_W-1:0] i_tck_wdata,
    output logic                  o_tck_ack,
    output logic                  o_tck_met_reset,
    output logic                  o_tck_err,
    output logic [REG_DATA_W-1:0] o_tck_rdata,
    output logic                  o_req,
    output logic                  o_req_write,
    output logic [REG_ADDR_W-1:0] o_req_addr,
    output logic [REG_DATA_W-1:0] o_req_wdata,
    input  logic                  i_gnt,
    input  logic                  i_ack,
    input  logic [REG_DATA_W-1:0] i_ack_rdata,
    input  logic                  i_ack_err
);

  typedef enum logic [1:0] {
    CORE_IDLE,
    CORE_REQ,
    CORE_WAIT,
    CORE_ACK
  } core_state_e;

  core_state_e                  state_r;
  core_state_e                  state_nxt;
  logic                         req_seen;
  logic                         fresh_r;
  logic                         fresh_nxt;
  logic                         dropped_r;
  logic                         dropped_nxt;
  logic                         ack_r;
  logic                         req_r;
  logic                         start;
  logic                         answer_reset;
  logic                         answer_access;
  logic                         write_r;
  logic        [REG_ADDR_W-1:0] addr_r;
  logic        [REG_DATA_W-1:0] wdata_r;
  logic                         met_reset_r;
  logic                         err_r;
  logic        [REG_DATA_W-1:0] rdata_r;

  // SYNCHRONIZER
  // No reset here. A core reset alone must leave the true request level
  // visible, so the first request seen after the reset is the real one.
  cmb_sync #(
      .WIDTH(1)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_async(i_tck_req),
      .o_sync (req_seen)
  );

  // HANDSHAKE
  // After a core reset the first request seen high may already have been
  // performed, so it is answered with met_reset and not performed again.
  always_comb begin
    state_nxt     = state_r;
    fresh_nxt     = fresh_r && req_seen;
    dropped_nxt   = dropped_r || !req_seen;
    start         = 1'b0;
    answer_reset  = 1'b0;
    answer_access = 1'b0;

    unique case (state_r)
      CORE_IDLE: begin
        dropped_nxt = 1'b0;
        if (req_seen && fresh_r) begin
          answer_reset = 1'b1;
          state_nxt    = CORE_ACK;
        end else if (req_seen) begin
          start     = 1'b1;
          state_nxt = CORE_REQ;
        end
      end
      CORE_REQ: begin
        if (i_gnt) begin
          state_nxt = CORE_WAIT;
        end
      end
      // A request dropped by a TAP reset completes without ack, so a new
      // request raised meanwhile is not answered with this result.
      CORE_WAIT: begin
        if (i_ack && (dropped_r || !req_seen)) begin
          state_nxt = CORE_IDLE;
        end else if (i_ack) begin
          answer_access = 1'b1;
          state_nxt     = CORE_ACK;
        end
      end
      CORE_ACK: begin
        if (!req_seen) begin
          state_nxt = CORE_IDLE;
        end
      end
      default: state_nxt = CORE_IDLE;
    endcase
  end

  // ack_r duplicates the ACK state in its own flop, so the crossing starts at a
  // flop and never at decode logic that could glitch. req_r does the same for
  // the REQ state toward the register file.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= CORE_IDLE;
      fresh_r   <= 1'b1;
      dropped_r <= 1'b0;
      ack_r     <= 1'b0;
      req_r     <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      fresh_r   <= fresh_nxt;
      dropped_r <= dropped_nxt;
      ack_r     <= (state_nxt == CORE_ACK);
      req_r     <= (state_nxt == CORE_REQ);
    end
  end

  // COMMAND COPY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      addr_r  <= '0;
      wdata_r <= '0;
    end else if (start) begin
      write_r <= i_tck_write;
      addr_r  <= i_tck_addr;
      wdata_r <= i_tck_wdata;
    end
  end

  // RESPONSE
  // Kept out of reset and frozen during it on purpose. An ack cut short by a
  // core reset may still reach the TCK side, which then samples this response.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && answer_reset) begin
      met_reset_r <= 1'b1;
      err_r       <= 1'b1;
      rdata_r     <= '0;
    end else if (i_rst_n && answer_access) begin
      met_reset_r <= 1'b0;
      err_r       <= i_ack_err;
      rdata_r     <= i_ack_rdata;
    end
  end

  // OUTPUTS
  assign o_tck_ack       = ack_r;
  assign o_tck_met_reset = met_reset_r;
  assign o_tck_err       = err_r;
  assign o_tck_rdata     = rdata_r;
  assign o_req           = req_r;
  assign o_req_write     = write_r;
  assign o_req_addr      = addr_r;
  assign o_req_wdata     = wdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ack_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ack_r && !req_seen |=> !ack_r)
  else $error("ack raised without a request");

  a_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r && req_seen |=> ack_r)
  else $error("ack dropped while request high");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req && !i_gnt |=> o_req && $stable(
      o_req_write
  ) && $stable(
      o_req_addr
  ) && $stable(
      o_req_wdata
  ))
  else $error("register request withdrawn or changed before grant");

  a_gnt_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt |-> o_req)
  else $error("grant without request");

  a_req_is_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req == (state_r == CORE_REQ))
  else $error("request flop differs from the REQ state");

  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> state_r == CORE_WAIT)
  else $error("register ack not expected");

  a_not_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> !fresh_r)
  else $error("request performed while fresh from reset");

  a_ack_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(ack_r) |-> !dropped_r)
  else $error("ack raised for a dropped request");

  a_rsp_frozen :
  assert property (@(posedge i_clk) ack_r || !i_rst_n |=> $stable(
      met_reset_r
  ) && $stable(
      err_r
  ) && $stable(
      rdata_r
  ))
  else $error("response changed while ack high or in reset");
`endif

endmodule
