// Proof wrapper of the register bridge: each TCK request performed at most once, across one-sided resets.
module cmb_bridge_fv
  import cmb_pkg::*;
#(
    parameter int unsigned STIM_W    = 64,
    parameter int unsigned TCK_RATIO = 6   // core edges at least between two TCK edges
) (
    input  logic              i_clk,    // global step, both clocks are gated from it
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  // TCK runs at one ninth of i_clk or slower. Six core edges per TCK edge are
  // enough for the proof, which covers that. With five, a stale acknowledge
  // left by a TAP reset can answer the next request.
  localparam int unsigned RATIO_W = $clog2(TCK_RATIO + 2);
  localparam int unsigned FREE_W = 3;  // free command and response bits

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets. Every
  // input sequence stays reachable for the proof. The bench drives all bits 0
  // for the initial steps, which holds both resets with both clocks running.
  logic              init;
  logic              tck_pick;
  logic              clk_pick;
  logic              trst_pin_n;
  logic              tlr_n;
  logic              rst_pin_n;
  logic              por_pin_n;
  logic              core_rst_raw_n;
  logic              cmd_valid;
  logic              cmd_write;
  logic [FREE_W-1:0] cmd_free;
  logic              gnt_pick;
  logic [FREE_W-1:0] ack_free;
  logic              ack_err_in;
  logic              watch_pick;
  logic              rst_stretch_r;

  assign init           = (i_stim[STIM_W-1:STIM_W-24] == '0);
  assign tck_pick       = !(i_stim[0] & i_stim[1]);
  assign clk_pick       = !i_stim[2];
  assign trst_pin_n     = !init && (|{i_stim[43:40], i_stim[8:3]});
  assign tlr_n          = !init && (|{i_stim[44], i_stim[39:34]});
  assign rst_pin_n      = !init && (|i_stim[14:9]) && !rst_stretch_r;
  assign por_pin_n      = !init && (|i_stim[33:28]);
  assign core_rst_raw_n = rst_pin_n && por_pin_n;
  assign cmd_write      = i_stim[16];
  assign cmd_free       = i_stim[19:17];
  assign gnt_pick       = i_stim[20];
  assign ack_free       = i_stim[23:21];
  assign ack_err_in     = i_stim[24];
  assign watch_pick     = i_stim[25] & i_stim[26] & i_stim[27];

  // A core reset that spans several TCK edges, rare with free pin bits alone.
  // Any pin sequence stays reachable with the stretch left idle.
  always_ff @(posedge i_clk) begin
    if (init) begin
      rst_stretch_r <= 1'b0;
    end else if (rst_stretch_r) begin
      rst_stretch_r <= |i_stim[48:45];
    end else begin
      rst_stretch_r <= &i_stim[51:45];
    end
  end

  // CLOCKS
  // Both clocks rise only with the global step, so the ghost below sees every
  // edge of either domain. The enables change while the global clock is low.
  logic               tck_en_r;
  logic               clk_en_r;
  logic               tck;
  logic               clk;
  logic [RATIO_W-1:0] core_edges_r;  // since the last TCK edge, saturating
  logic               tck_allowed;

  assign tck_allowed = (32'(core_edges_r) >= TCK_RATIO);

  always_ff @(negedge i_clk) begin
    tck_en_r <= tck_pick && tck_allowed;
    clk_en_r <= clk_pick;
  end

  assign tck = i_clk & tck_en_r;
  assign clk = i_clk & clk_en_r;

  always_ff @(posedge i_clk) begin
    if (tck_en_r) begin
      core_edges_r <= '0;
    end else if (clk_en_r && (32'(core_edges_r) <= TCK_RATIO)) begin
      core_edges_r <= core_edges_r + 1'b1;
    end
  end

  // TAP RESETS
  // TRST falls between clock edges, where the global clock falls, and clears
  // the TCK side at once. It rises with a TCK edge, as the reset synchronizer
  // releases it, and any later edge is reachable through the free pin.
  // Test-Logic-Reset is a synchronous reset of the TCK side.
  // Both are read as data too, by the assertions and to keep commands out of
  // either reset
  /* verilator lint_off SYNCASYNCNET */
  logic trst_pin_r;
  logic trst_sync_r;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(negedge i_clk) begin
    trst_pin_r <= trst_pin_n;
  end

  always_ff @(posedge tck or negedge trst_pin_r) begin
    if (!trst_pin_r) begin
      trst_sync_r <= 1'b0;
    end else begin
      trst_sync_r <= 1'b1;
    end
  end

  // The controller gives no Update-DR while either reset holds the TCK side
  assign cmd_valid = i_stim[15] && trst_sync_r && tlr_n;

  // COMMANDS
  // Bit 0 of the write data tags the watched command, and bit 1 marks every
  // command that the TCK side is handed. A request performed with bit 1 clear
  // carries the reset value of the held command, so it was invented.
  logic                         watch_used_r;
  logic                         cmd_tag;
  logic        [REG_ADDR_W-1:0] cmd_addr;
  logic        [REG_DATA_W-1:0] cmd_wdata;
  regacc_rsp_t                  rsp;
  logic                         tck_req;
  logic                         tck_write;
  logic        [REG_ADDR_W-1:0] tck_addr;
  logic        [REG_DATA_W-1:0] tck_wdata;
  logic                         core_ack;
  logic                         core_met_reset;
  logic                         core_err;
  logic        [REG_DATA_W-1:0] core_rdata;

  // A command taken while the core is in reset is watched more often, because
  // its refusal is rare in the random bench.
  assign cmd_tag   = (watch_pick || (i_stim[25] && rsp.core_reset)) && !watch_used_r;
  assign cmd_addr  = REG_ADDR_W'(cmd_free);
  assign cmd_wdata = REG_DATA_W'({cmd_free, 1'b1, cmd_tag});

  cmb_bridge_tck u_tck (
      .i_tck          (tck),
      .i_trst_n       (trst_sync_r),
      .i_trst_pin_n   (trst_pin_r),
      .i_rst_n        (tlr_n),
      .i_cmd_valid    (cmd_valid),
      .i_cmd_write    (cmd_write),
      .i_cmd_addr     (cmd_addr),
      .i_cmd_wdata    (cmd_wdata),
      .o_rsp          (rsp),
      .i_rst_pin_n    (rst_pin_n),
      .i_por_pin_n    (por_pin_n),
      .o_req          (tck_req),
      .o_req_write    (tck_write),
      .o_req_addr     (tck_addr),
      .o_req_wdata    (tck_wdata),
      .i_ack          (core_ack),
      .i_ack_met_reset(core_met_reset),
      .i_ack_err      (core_err),
      .i_ack_rdata    (core_rdata)
  );

  // CORE SIDE
  logic                  core_rst_n;
  logic                  req;
  logic                  req_write;
  logic [REG_ADDR_W-1:0] req_addr;
  logic [REG_DATA_W-1:0] req_wdata;
  logic                  gnt;
  logic                  ack_r;
  logic                  ack_err_r;
  logic [REG_DATA_W-1:0] ack_rdata_r;
  logic                  waited_r;

  cmb_rst_sync u_core_rst_sync (
      .i_clk  (clk),
      .i_rst_n(core_rst_raw_n),
      .o_rst_n(core_rst_n)
  );

  cmb_bridge_core u_core (
      .i_clk          (clk),
      .i_rst_n        (core_rst_n),
      .i_tck_req      (tck_req),
      .i_tck_write    (tck_write),
      .i_tck_addr     (tck_addr),
      .i_tck_wdata    (tck_wdata),
      .o_tck_ack      (core_ack),
      .o_tck_met_reset(core_met_reset),
      .o_tck_err      (core_err),
      .o_tck_rdata    (core_rdata),
      .o_req          (req),
      .o_req_write    (req_write),
      .o_req_addr     (req_addr),
      .o_req_wdata    (req_wdata),
      .i_gnt          (gnt),
      .i_ack          (ack_r),
      .i_ack_rdata    (ack_rdata_r),
      .i_ack_err      (ack_err_r)
  );

  // Register file stand-in: a grant within two cycles as the arbiter promises,
  // the response one cycle after the grant.
  assign gnt = core_rst_n && req && (gnt_pick || waited_r);

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      waited_r    <= 1'b0;
      ack_r       <= 1'b0;
      ack_err_r   <= 1'b0;
      ack_rdata_r <= '0;
    end else begin
      waited_r <= req && !gnt;
      ack_r    <= gnt;
      if (gnt) begin
        ack_err_r   <= ack_err_in;
        ack_rdata_r <= REG_DATA_W'(ack_free);
      end
    end
  end

  // GHOST
  // The watched command is the one accepted with its tag set. Its copy, the
  // number of times the core performed it and the register file answer to
  // that access are kept here. They clear only in the initial steps. Only the
  // bits that carry free values are compared, because the bridge moves every
  // bit of a word the same way and the constant bits would only slow the proof.
  logic              accept;
  logic              perform;
  logic              watch_perform;
  logic              watch_live_r;
  logic              last_watched_r;  // the held command is the watched one
  logic              watch_write_r;
  logic [FREE_W-1:0] watch_addr_r;
  logic [FREE_W+1:0] watch_wdata_r;
  logic [       1:0] watch_performs_r;
  logic              watch_err_r;
  logic [FREE_W-1:0] watch_rdata_r;

  assign accept        = tck_en_r && cmd_valid && !rsp.pending;
  assign perform       = clk_en_r && gnt;
  assign watch_perform = perform && req_wdata[0];

  always_ff @(posedge i_clk) begin
    if (init) begin
      watch_used_r     <= 1'b0;
      watch_live_r     <= 1'b0;
      last_watched_r   <= 1'b0;
      watch_write_r    <= 1'b0;
      watch_addr_r     <= '0;
      watch_wdata_r    <= '0;
      watch_performs_r <= '0;
      watch_err_r      <= 1'b0;
      watch_rdata_r    <= '0;
    end else begin
      if (accept) begin
        last_watched_r <= cmd_tag;
      end
      if (accept && cmd_tag) begin
        watch_used_r  <= 1'b1;
        watch_live_r  <= 1'b1;
        watch_write_r <= cmd_write;
        watch_addr_r  <= cmd_free;
        watch_wdata_r <= {cmd_free, 1'b1, cmd_tag};
      end
      if (watch_perform) begin
        watch_performs_r <= watch_performs_r + 2'(watch_performs_r != 2'd3);
        watch_err_r      <= ack_err_in;
        watch_rdata_r    <= ack_free;
      end
    end
  end

  // A response of the watched command that claims no reset. The response
  // shows core_reset also while the core is in reset now, so a refusal is told
  // by the stored bit.
  logic watch_clean_done;
  logic watch_cut_done;
  logic refused;

  assign refused          = u_tck.rsp_r.core_reset;
  assign watch_clean_done = last_watched_r && rsp.done && !rsp.met_reset && !refused;
  assign watch_cut_done   = last_watched_r && rsp.done && !rsp.met_reset && refused;

  // Activity seen by the bench
  assign o_events         = {watch_cut_done, watch_clean_done, watch_perform, accept};

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_perform_once_f :
  assert property (@(posedge i_clk) init || !watch_perform || (watch_performs_r == '0));

  a_perform_watched_f :
  assert property (@(posedge i_clk) init || !watch_perform || (watch_live_r
    && ({req_write, req_addr[FREE_W-1:0], req_wdata[FREE_W+1:0]} == {watch_write_r, watch_addr_r, watch_wdata_r})));

  a_no_invented_f :
  assert property (@(posedge i_clk) init || !perform || req_wdata[1]);

  a_clean_response_f :
  assert property (@(posedge i_clk) init || !watch_clean_done || ((watch_performs_r == 2'd1)
    && (rsp.rdata[FREE_W-1:0] == watch_rdata_r) && (rsp.error == watch_err_r)));

  a_cut_not_performed_f :
  assert property (@(posedge i_clk) init || !watch_cut_done || (watch_performs_r == '0));

  // TRST takes the request down before the next edge of either clock
  a_req_low_in_trst_f :
  assert property (@(posedge i_clk) init || trst_sync_r || !tck_req);

`ifdef FORMAL
  // Both sides held in reset with both clocks running for the first steps, as
  // the bench does, and never again. The ghost clears only then.
  localparam int unsigned INIT_STEPS = 2 * TCK_RATIO + 4;

  logic [7:0] init_steps_r = '0;

  always_ff @(posedge i_clk) begin
    if (32'(init_steps_r) != INIT_STEPS) init_steps_r <= init_steps_r + 1'b1;
  end

  always_comb begin
    if (32'(init_steps_r) != INIT_STEPS) begin
      assume (init && tck_pick && clk_pick);
    end else begin
      assume (!init);
    end
  end

`else
  // PROPERTIES, SIMULATION FORM
  a_perform_once :
  assert property (@(posedge i_clk) disable iff (init) watch_perform |-> watch_performs_r == '0);

  a_perform_watched :
  assert property (@(posedge i_clk) disable iff (init) watch_perform |-> watch_live_r
    && {req_write, req_addr[FREE_W-1:0], req_wdata[FREE_W+1:0]} == {watch_write_r, watch_addr_r, watch_wdata_r});

  a_no_invented :
  assert property (@(posedge i_clk) disable iff (init) perform |-> req_wdata[1]);

  a_clean_response :
  assert property (@(posedge i_clk) disable iff (init) watch_clean_done |->
    watch_performs_r == 2'd1 && rsp.rdata[FREE_W-1:0] == watch_rdata_r && rsp.error == watch_err_r);

  a_cut_not_performed :
  assert property (@(posedge i_clk) disable iff (init) watch_cut_done |-> watch_performs_r == '0);

  a_req_low_in_trst :
  assert property (@(posedge i_clk) disable iff (init) !trst_sync_r |-> !tck_req);
`endif

endmodule
