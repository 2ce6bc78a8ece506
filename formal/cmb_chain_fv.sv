// Proof wrapper of the serial repair chain: rotations, updates, the valid state and the rotation bound.
module cmb_chain_fv
  import cmb_pkg::*;
#(
`ifdef FORMAL
    parameter int unsigned STIM_W = 64 + REG_DATA_W + (cmb_cfg_pkg::NUM_INST + 1) * REPAIR_W
                                    + cmb_cfg_pkg::NUM_INST + 3
`else
    parameter int unsigned STIM_W = 64
`endif
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       5:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned COL_BASE = MAX_SPARE_ROWS * SPARE_ROW_W;  // first column field

  // CHAIN LAYOUT
  // Written here from the segment format, apart from the design's tables.
  function automatic int unsigned rows_of(input int unsigned inst);
    return int'(cmb_cfg_pkg::INST[inst].spare_rows);
  endfunction

  function automatic int unsigned cols_of(input int unsigned inst);
    return int'(cmb_cfg_pkg::INST[inst].spare_cols);
  endfunction

  function automatic int unsigned bits_of(input int unsigned inst);
    return rows_of(inst) * SPARE_ROW_W + cols_of(inst) * SPARE_COL_W;
  endfunction

  function automatic int unsigned first_of(input int unsigned inst);
    int unsigned first = 0;
    for (int unsigned j = 0; j < NUM_INST; j++) begin
      if (j < inst) first += bits_of(j);
    end
    return first;
  endfunction

  localparam int unsigned CHAIN_LEN = first_of(NUM_INST);
  localparam int unsigned ROTATION = CHAIN_LEN + 1;
  localparam int unsigned POS_W = $clog2(ROTATION + 1);
  localparam int unsigned ROTATION_LIMIT = CHAIN_LEN + 16;
  localparam int unsigned COMMAND_LIMIT = 8;
  localparam int unsigned BUSY_W = $clog2(ROTATION_LIMIT + 2);

  // Instance of a chain position, counted in the order in which bits leave
  function automatic int unsigned inst_at(input int unsigned pos);
    int unsigned inst = 0;
    for (int unsigned j = 1; j < NUM_INST; j++) begin
      if (pos >= first_of(j)) inst = j;
    end
    return inst;
  endfunction

  // Repair word bit held at a chain position
  function automatic int unsigned word_bit_at(input int unsigned pos);
    int unsigned inst = inst_at(pos);
    int unsigned offset = pos - first_of(inst);
    int unsigned row_bits = rows_of(inst) * SPARE_ROW_W;
    return (offset < row_bits) ? offset : COL_BASE + offset - row_bits;
  endfunction

  // Repair word fields of the spares an instance has
  function automatic logic [REPAIR_W-1:0] fields_of(input int unsigned inst);
    logic [REPAIR_W-1:0] fields = '0;
    for (int unsigned pos = 0; pos < CHAIN_LEN; pos++) begin
      if (inst_at(pos) == inst) fields[word_bit_at(pos)] = 1'b1;
    end
    return fields;
  endfunction

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets,
  // single-bit chain commands and small instance numbers. Every input
  // sequence stays reachable for the proof. The proof's stimulus also carries
  // the words and the group and transparent picks, and the bench fills them
  // from its 64 bits.
  logic                               rst_n;
  logic                               por_n;
  logic         [           1:0]      access_pick;  // register access, START, fuse command
  logic                               write_pick;
  logic         [           2:0]      addr_pick;
  logic                               retest_pick;
  logic                               abort_pick;
  logic                               end_pick;
  logic                               pass_end_pick;
  logic         [  NUM_INST-1:0]      sel_pick;
  logic         [  NUM_INST-1:0]      result_pick;
  logic         [  NUM_INST-1:0]      busy_pick;
  logic         [  NUM_INST-1:0][1:0] verdict_pick;
  logic         [           2:0]      step_pick;
  logic         [           1:0]      target_pick;
  logic                               subst_pick;
  logic         [REG_DATA_W-1:0]      wdata;
  repair_word_t                       fuse_word;
  repair_word_t [  NUM_INST-1:0]      result_word;
  logic                               trans_pick;
  logic                               mode_pick;  // MODE.transparent outside a pass start
  logic                               grp_end_pick;
  logic         [  NUM_INST-1:0]      grp_pick;

  assign rst_n         = |i_stim[8:0];
  assign por_n         = rst_n || (|i_stim[11:9]);
  assign access_pick   = i_stim[13:12];
  assign write_pick    = i_stim[14] | i_stim[15];
  assign addr_pick     = i_stim[18:16];
  assign retest_pick   = i_stim[19];
  assign abort_pick    = &i_stim[25:20];
  assign end_pick      = &i_stim[29:26];
  assign pass_end_pick = &i_stim[32:30];
  assign sel_pick      = i_stim[33+:NUM_INST];
  assign result_pick   = i_stim[36+:NUM_INST] & i_stim[39+:NUM_INST];
  assign busy_pick     = i_stim[42+:NUM_INST];
  assign verdict_pick  = i_stim[45+:2*NUM_INST];
  assign step_pick     = i_stim[53:51];
  assign target_pick   = i_stim[55:54];
  assign subst_pick    = i_stim[56];

`ifdef FORMAL
  localparam int unsigned GROUP_BASE = 64 + REG_DATA_W + (NUM_INST + 1) * REPAIR_W;

  assign wdata     = i_stim[64+:REG_DATA_W];
  assign fuse_word = repair_word_t'(i_stim[64+REG_DATA_W+:REPAIR_W]);
  for (genvar i = 0; i < NUM_INST; i++) begin : g_word
    assign result_word[i] = repair_word_t'(i_stim[64+REG_DATA_W+(i+1)*REPAIR_W+:REPAIR_W]);
  end
  assign trans_pick   = i_stim[GROUP_BASE];
  assign mode_pick    = i_stim[GROUP_BASE+1];
  assign grp_end_pick = i_stim[GROUP_BASE+2];
  assign grp_pick     = i_stim[GROUP_BASE+3+:NUM_INST];
`else
  assign trans_pick   = i_stim[63] ^ i_stim[14];
  assign mode_pick    = i_stim[16] ^ i_stim[56];
  assign grp_end_pick = i_stim[21] & i_stim[27];
  assign grp_pick     = i_stim[36+:NUM_INST] ^ i_stim[48+:NUM_INST];

  logic [2*REPAIR_W-1:0] spread;

  assign spread = (2 * REPAIR_W)'({(2 * REPAIR_W + STIM_W - 1) / STIM_W{i_stim}});

  always_comb begin
    wdata = i_stim[63:32];
    if (addr_pick[2:1] == 2'd0) begin
      if (!i_stim[57]) wdata = REG_DATA_W'(1) << i_stim[59:58];
    end else if (addr_pick == 3'd2) begin
      if (!i_stim[57]) wdata = REG_DATA_W'(i_stim[59:58]);
    end
  end

  assign fuse_word = repair_word_t'(spread[REPAIR_W-1:0]);
  for (genvar i = 0; i < NUM_INST; i++) begin : g_word
    assign result_word[i] = repair_word_t'(spread[i+:REPAIR_W] ^ spread[2*REPAIR_W-1-:REPAIR_W]);
  end
`endif

  // REGISTER ACCESS
  // The register file serves one access at a time, R cycles apart, and a
  // chain register access, START and a fuse command are each an access of
  // their own. The repair controller performs an access in the cycle after
  // its request.
  localparam int unsigned ACCESS_GAP = 3 + 2 * fabric_levels(NUM_INST);
  localparam int unsigned GAP_W = $clog2(ACCESS_GAP + 1);
  localparam logic [REG_ADDR_W-1:0] ADDR_CHAIN_CTRL = REG_RA_BASE + 10'h10;
  localparam logic [REG_ADDR_W-1:0] ADDR_CHAIN_STATUS = REG_RA_BASE + 10'h11;
  localparam logic [REG_ADDR_W-1:0] ADDR_CHAIN_INST = REG_RA_BASE + 10'h12;
  localparam logic [REG_ADDR_W-1:0] ADDR_CHAIN_WORD0 = REG_RA_BASE + 10'h14;
  localparam logic [7:0][REG_ADDR_W-1:0] ADDR_TABLE = {
    REG_RA_BASE,
    ADDR_CHAIN_STATUS,
    ADDR_CHAIN_WORD0 + 10'd2,
    ADDR_CHAIN_WORD0 + 10'd1,
    ADDR_CHAIN_WORD0,
    ADDR_CHAIN_INST,
    ADDR_CHAIN_CTRL,
    ADDR_CHAIN_CTRL
  };

  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic     access_free;
  logic     start_pick;
  logic     fuse_pick;

  always_comb begin
    reg_req       = '0;
    reg_req.valid = (access_pick == 2'd1) && access_free;
    reg_req.write = write_pick;
    reg_req.addr  = ADDR_TABLE[addr_pick];
    reg_req.wdata = wdata;
  end

  assign start_pick = (access_pick == 2'd2) && i_stim[60] && i_stim[61] && access_free;
  assign fuse_pick  = (access_pick == 2'd3) && i_stim[62] && access_free;

  logic [GAP_W-1:0] gap_r;  // cycles since the last access, saturating

  assign access_free = (32'(gap_r) >= ACCESS_GAP - 1);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gap_r <= GAP_W'(ACCESS_GAP);
    end else if (reg_req.valid || start_pick || fuse_pick) begin
      gap_r <= '0;
    end else if (32'(gap_r) < ACCESS_GAP) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // RUN
  // The sequencer's view: START while the chain and the fuse controller are
  // idle, the pass start one cycle after busy rises, and for a retest run the
  // test pass end, the wait for the hand-over and the retest pass. ABORT ends
  // the wait and takes priority over a retest go in the same cycle. Analysis
  // results arrive for selected instances during a pass and hold until the
  // next pass start, also in a transparent run. The register file refuses a
  // transparent START with retest. A group end comes only in a run and at
  // least two cycles after its pass start, as the sequencer's drain is longer.
  // The repair controller samples MODE.transparent only with the pass start,
  // so it is free in every other cycle.
  typedef enum logic [1:0] {
    RUN_TEST,
    RUN_WAIT,
    RUN_RETEST
  } run_phase_e;

  logic                        run_r;
  logic                        run_q_r;
  logic                        retest_run_r;
  logic                        trans_run_r;  // the last run started is transparent
  logic         [         1:0] pass_age_r;  // cycles since the pass start, 0 to 2
  logic                        retest_start_r;
  logic                        aborted_r;
  run_phase_e                  phase_r;
  logic         [NUM_INST-1:0] sel_r;
  logic         [NUM_INST-1:0] ra_valid_r;
  ra_verdict_e  [NUM_INST-1:0] ra_verdict_r;
  repair_word_t [NUM_INST-1:0] ra_word_r;
  logic                        fuse_busy_r;
  logic                        chain_busy;
  logic                        start;
  logic                        pass_start;
  logic                        pass_end;
  logic                        abort;
  logic                        run_end;
  logic                        retest_go;
  logic                        transparent;
  logic                        grp_end;
  logic         [NUM_INST-1:0] grp_mask;

  assign start = start_pick && !run_r && !fuse_busy_r && !chain_busy;
  assign pass_start = (run_r && !run_q_r) || retest_start_r;
  assign pass_end   = run_r && (phase_r == RUN_TEST) && retest_run_r && !aborted_r && !pass_start
                   && pass_end_pick;
  assign abort = run_r && !aborted_r && abort_pick;
  assign run_end    = run_r && !pass_start && end_pick &&
                      (aborted_r || ((phase_r == RUN_TEST) && !retest_run_r) ||
                       (phase_r == RUN_RETEST));
  assign transparent = pass_start ? trans_run_r : mode_pick;
  assign grp_end = run_r && !pass_start && (pass_age_r == 2'd2) && grp_end_pick;
  assign grp_mask = sel_r & grp_pick;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      run_r          <= 1'b0;
      run_q_r        <= 1'b0;
      retest_run_r   <= 1'b0;
      trans_run_r    <= 1'b0;
      pass_age_r     <= '0;
      retest_start_r <= 1'b0;
      aborted_r      <= 1'b0;
      phase_r        <= RUN_TEST;
      sel_r          <= '0;
      ra_valid_r     <= '0;
      ra_verdict_r   <= {NUM_INST{RA_NOT_RUN}};
    end else begin
      run_q_r        <= run_r;
      retest_start_r <= retest_go && !abort;

      if (start) begin
        run_r        <= 1'b1;
        retest_run_r <= retest_pick;
        trans_run_r  <= trans_pick && !retest_pick;
        aborted_r    <= 1'b0;
        phase_r      <= RUN_TEST;
        sel_r        <= sel_pick;
      end else if (run_end) begin
        run_r <= 1'b0;
      end

      if (abort) aborted_r <= 1'b1;

      if (start) begin
        pass_age_r <= '0;
      end else if (pass_start) begin
        pass_age_r <= 2'd1;
      end else if (pass_age_r == 2'd1) begin
        pass_age_r <= 2'd2;
      end

      if (pass_end) begin
        phase_r <= RUN_WAIT;
      end else if (retest_go && !abort) begin
        phase_r <= RUN_RETEST;
      end

      for (int unsigned i = 0; i < NUM_INST; i++) begin
        if (pass_start) begin
          ra_valid_r[i]   <= 1'b0;
          ra_verdict_r[i] <= RA_NOT_RUN;
        end else if (run_r && !aborted_r && sel_r[i] && !ra_valid_r[i] && result_pick[i]) begin
          ra_valid_r[i] <= 1'b1;
          ra_verdict_r[i] <= (verdict_pick[i] == RA_NOT_RUN) ? RA_CLEAN : ra_verdict_e'(verdict_pick[i]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      if (!ra_valid_r[i]) ra_word_r[i] <= result_word[i];
    end
  end

  // FUSE CONTROLLER
  // Steps as the interface allows them: clear, capture, update and open
  // outside a rotation, then advances to ascending targets and a close, each
  // once the previous one has been answered. The tree keeps the commands in
  // order, so a step need not wait until the previous one has reached the
  // segments. A load substitutes and PROGRAM collects, so one rotation never
  // mixes the two. The command ends once its steps have reached the segments,
  // as the fuse controller settles before it ends.
  typedef enum logic [2:0] {
    STEP_CLEAR,
    STEP_CAPTURE,
    STEP_UPDATE,
    STEP_OPEN,
    STEP_GO,
    STEP_CLOSE,
    STEP_END,
    STEP_NONE
  } step_e;

  logic                      rot_fuse_r;  // between open and closed
  logic                      owed_r;  // a go or close not yet answered
  logic                      closing_r;
  logic                      went_r;
  logic                      subst_r;
  logic         [INST_W-1:0] last_target_r;
  logic         [INST_W-1:0] fuse_target;
  logic                      fuse_idle;
  logic                      fuse_ready;
  logic                      in_flight;  // a command on its way to the segments
  logic                      fuse_clear;
  logic                      fuse_capture;
  logic                      fuse_update;
  logic                      fuse_open;
  logic                      fuse_go;
  logic                      fuse_close;
  logic                      fuse_end;
  logic                      fuse_at;
  logic                      fuse_closed;
  repair_word_t              fuse_collected;
  step_e                     step;

  assign step = step_e'(step_pick);
  assign fuse_target = INST_W'(target_pick);
  assign fuse_idle = fuse_busy_r && !rot_fuse_r;
  assign fuse_ready = fuse_busy_r && rot_fuse_r && !owed_r && !closing_r;

  assign fuse_clear = fuse_idle && (step == STEP_CLEAR);
  assign fuse_capture = fuse_idle && (step == STEP_CAPTURE);
  assign fuse_update = fuse_idle && (step == STEP_UPDATE);
  assign fuse_open = fuse_idle && (step == STEP_OPEN);
  assign fuse_end = fuse_idle && (step == STEP_END) && !in_flight;
  assign fuse_go      = fuse_ready && (step == STEP_GO) && (32'(fuse_target) < NUM_INST)
                     && (!went_r || (fuse_target > last_target_r));
  assign fuse_close = fuse_ready && (step == STEP_CLOSE);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fuse_busy_r   <= 1'b0;
      rot_fuse_r    <= 1'b0;
      owed_r        <= 1'b0;
      closing_r     <= 1'b0;
      went_r        <= 1'b0;
      subst_r       <= 1'b0;
      last_target_r <= '0;
    end else begin
      if (fuse_pick && !fuse_busy_r && !run_r && !chain_busy) begin
        fuse_busy_r <= 1'b1;
      end else if (fuse_end) begin
        fuse_busy_r <= 1'b0;
      end

      if (fuse_open) begin
        rot_fuse_r <= 1'b1;
        closing_r  <= 1'b0;
        went_r     <= 1'b0;
        subst_r    <= subst_pick;
      end else if (fuse_closed) begin
        rot_fuse_r <= 1'b0;
      end

      if (fuse_go || fuse_close) begin
        owed_r <= 1'b1;
      end else if (fuse_at || fuse_closed) begin
        owed_r <= 1'b0;
      end

      if (fuse_close) closing_r <= 1'b1;

      if (fuse_go) begin
        went_r        <= 1'b1;
        last_target_r <= fuse_target;
      end
    end
  end

  // DUT
  // Repair controller, chain controller, fan-out tree and one segment per
  // instance, wired as in the top level. Each wrapper's applied repair
  // register is cleared by power-on reset only.
  logic                           chain_capture;
  logic                           chain_use_analysis;
  logic                           chain_shift;
  logic                           chain_replace;
  logic                           chain_update;
  logic                           chain_inst_write;
  logic         [CHAIN_WORDS-1:0] chain_window_write;
  logic         [ REG_DATA_W-1:0] chain_wdata;
  logic         [     INST_W-1:0] chain_inst;
  repair_word_t                   window;
  logic                           window_valid;
  logic                           captured;
  logic                           valid;
  logic                           rotating;
  logic                           ctrl_busy;
  logic                           applied_pulse;
  logic                           ra_valid_out;
  chain_cmd_t                     root_cmd;
  logic         [   NUM_INST-1:0] seal;
  chain_cmd_t   [   NUM_INST-1:0] seg_cmd;
  logic         [     NUM_INST:0] serial;
  logic         [   NUM_INST-1:0] seg_update;
  repair_word_t [   NUM_INST-1:0] seg_word;
  repair_word_t [   NUM_INST-1:0] applied_r;

  /* verilator lint_off PINCONNECTEMPTY */
  cmb_repair_ctrl u_repair_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_reg_req           (reg_req),
      .o_reg_rsp           (reg_rsp),
      .i_run_busy          (run_r),
      .i_fuse_busy         (fuse_busy_r),
      .i_abort             (abort),
      .i_pass_start        (pass_start),
      .i_retest_pass       (retest_start_r),
      .i_inst_sel          (sel_r),
      .i_pass_end          (pass_end),
      .o_retest_go         (retest_go),
      .i_grp_end           (grp_end),
      .i_grp_mask          (grp_mask),
      .i_rom_run           (1'b0),
      .i_transparent       (transparent),
      .i_seq_aborted       (aborted_r),
      .i_reg_aborted       (1'b0),
      .i_err_code          (ERR_NONE),
      .o_seal              (seal),
      .i_ra_valid          (ra_valid_r),
      .i_ra_busy           (busy_pick),
      .i_ra_verdict        (ra_verdict_r),
      .o_ra_valid          (ra_valid_out),
      .o_chain_capture     (chain_capture),
      .o_chain_use_analysis(chain_use_analysis),
      .o_chain_shift       (chain_shift),
      .o_chain_replace     (chain_replace),
      .o_chain_update      (chain_update),
      .o_chain_inst_write  (chain_inst_write),
      .o_chain_window_write(chain_window_write),
      .o_chain_wdata       (chain_wdata),
      .i_chain_inst        (chain_inst),
      .i_chain_window      (window),
      .i_chain_window_valid(window_valid),
      .i_chain_captured    (captured),
      .i_chain_valid       (valid),
      .i_chain_rotating    (rotating),
      .i_chain_busy        (ctrl_busy),
      .o_chain_busy        (chain_busy),
      .o_prog_qualify      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  cmb_chain_ctrl u_chain_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_capture     (chain_capture),
      .i_use_analysis(chain_use_analysis),
      .i_shift       (chain_shift),
      .i_replace     (chain_replace),
      .i_update      (chain_update),
      .i_inst_write  (chain_inst_write),
      .i_window_write(chain_window_write),
      .i_wdata       (chain_wdata),
      .o_chain_inst  (chain_inst),
      .o_window      (window),
      .o_window_valid(window_valid),
      .o_captured    (captured),
      .o_valid       (valid),
      .o_rotating    (rotating),
      .o_busy        (ctrl_busy),
      .o_applied     (applied_pulse),
      .i_fuse_clear  (fuse_clear),
      .i_fuse_capture(fuse_capture),
      .i_fuse_update (fuse_update),
      .i_fuse_open   (fuse_open),
      .i_fuse_go     (fuse_go),
      .i_fuse_target (fuse_target),
      .i_fuse_word   (fuse_word),
      .i_fuse_subst  (subst_r),
      .i_fuse_close  (fuse_close),
      .o_fuse_at     (fuse_at),
      .o_fuse_word   (fuse_collected),
      .o_fuse_closed (fuse_closed),
      .o_cmd         (root_cmd),
      .o_serial      (serial[NUM_INST]),
      .i_serial      (serial[0])
  );

  cmb_chain_tree u_chain_tree (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_cmd  (root_cmd),
      .o_cmd  (seg_cmd)
  );

  for (genvar i = 0; i < NUM_INST; i++) begin : g_inst
    cmb_repair_seg #(
        .INST_IDX(i)
    ) u_seg (
        .i_clk       (i_clk),
        .i_rst_n     (rst_n),
        .i_cmd       (seg_cmd[i]),
        .i_serial    (serial[i+1]),
        .o_serial    (serial[i]),
        .i_ra_valid  (ra_valid_r[i]),
        .i_ra_verdict(ra_verdict_r[i]),
        .i_ra_word   (ra_word_r[i]),
        .i_applied   (applied_r[i]),
        .o_update    (seg_update[i]),
        .o_word      (seg_word[i])
    );

    always_ff @(posedge i_clk) begin
      if (!por_n) begin
        applied_r[i] <= '0;
      end else if (seg_update[i]) begin
        applied_r[i] <= seg_word[i];
      end
    end
  end

  logic [NUM_INST-1:0] absent_ok;  // fields of absent spares read 0

  always_comb begin
    for (int unsigned i = 0; i < NUM_INST; i++)
    absent_ok[i] = ((seg_word[i] & ~fields_of(i)) == '0);
  end

  // LOOP
  // Every bit of the chain in the order in which it leaves towards the
  // controller, ending with the controller's serial output register.
  logic [ROTATION-1:0] loop;

  always_comb begin
    for (int unsigned pos = 0; pos < CHAIN_LEN; pos++) begin
      loop[pos] = seg_word[inst_at(pos)][word_bit_at(pos)];
    end
    loop[CHAIN_LEN] = serial[NUM_INST];
  end

  // COMMAND GHOST
  // The controller's root command, delayed to the cycle in which the
  // segments must act on it. Each capture, update and clear asked of the
  // controller reaches the root once, in the cycle it is asked or in the
  // next, and the root carries no other. Shifts are the controller's own
  // choice and are checked by the rotation ghost.
  localparam chain_cmd_t ORDERS = '{
      shift: 1'b0,
      capture: 1'b1,
      use_analysis: 1'b0,
      update: 1'b1,
      clear: 1'b1
  };

  chain_cmd_t                 asked;
  chain_cmd_t                 owed_cmd_r;  // asked, not yet at the root
  chain_cmd_t [CHAIN_LAT-1:0] cmd_pipe_r;
  chain_cmd_t                 due_cmd;
  logic                       host_rotate;
  logic                       host_command;
  logic                       asked_ok;

  always_comb begin
    asked = '0;
    asked.capture = chain_capture || fuse_capture;
    asked.use_analysis = fuse_capture || (chain_capture && chain_use_analysis);
    asked.update = chain_update || fuse_update;
    asked.clear = fuse_clear;

    asked_ok = (((owed_cmd_r & ~root_cmd) & ORDERS) == '0)
            && (((root_cmd & ~(owed_cmd_r | asked)) & ORDERS) == '0)
            && (((owed_cmd_r & asked) & ORDERS) == '0)
            && (root_cmd.capture ? (root_cmd.use_analysis == (owed_cmd_r.capture ?
                owed_cmd_r.use_analysis : asked.use_analysis)) : !root_cmd.use_analysis);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owed_cmd_r <= '0;
      cmd_pipe_r <= '0;
    end else begin
      owed_cmd_r              <= asked & ~root_cmd & ORDERS;
      owed_cmd_r.use_analysis <= asked.use_analysis;
      cmd_pipe_r              <= {cmd_pipe_r[CHAIN_LAT-2:0], root_cmd};
    end
  end

  assign due_cmd      = cmd_pipe_r[CHAIN_LAT-1];
  assign in_flight    = (owed_cmd_r != '0) || (cmd_pipe_r != '0);
  assign host_rotate  = chain_shift || chain_replace;
  assign host_command = host_rotate || chain_capture || chain_update;

  // ROTATION GHOST
  // A rotation starts with an accepted SHIFT or REPLACE or with a fuse open.
  // It counts the shifts that reach the segments and ends when CHAIN_STATUS
  // busy falls or the fuse controller is told closed.
  logic              rot_r;
  logic              rot_host_r;
  logic              rot_replace_r;
  logic [INST_W-1:0] rot_target_r;
  logic [ POS_W-1:0] shifts_r;
  logic              host_end;
  logic              rot_end;
  logic              collect_end;
  logic              window_target;

  assign host_end      = rot_r && rot_host_r && !chain_busy;
  assign rot_end       = host_end || fuse_closed;
  assign window_target = (32'(rot_target_r) < NUM_INST);
  assign collect_end   = host_end && !rot_replace_r && window_target;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rot_r         <= 1'b0;
      rot_host_r    <= 1'b0;
      rot_replace_r <= 1'b0;
      rot_target_r  <= '0;
      shifts_r      <= '0;
    end else begin
      if (host_rotate || fuse_open) begin
        rot_r         <= 1'b1;
        rot_host_r    <= host_rotate;
        rot_replace_r <= chain_replace;
        rot_target_r  <= host_rotate ? chain_inst : '0;
      end else if (rot_end) begin
        rot_r <= 1'b0;
      end

      if (fuse_go) rot_target_r <= fuse_target;

      if (rot_end) begin
        shifts_r <= '0;
      end else if (due_cmd.shift && (shifts_r != '1)) begin
        shifts_r <= shifts_r + 1'b1;
      end
    end
  end

  // DESIGN STATE
  // The chain controller's rotation state, read for the invariants below
  // that make the proof inductive.
  logic                 rotation_on;
  logic                 ctrl_host;
  logic                 ctrl_closing;
  logic                 ctrl_subst;
  logic                 pending;
  logic                 at;
  logic                 target_valid;
  logic [    POS_W-1:0] issued;
  logic [    POS_W-1:0] done;
  logic [    POS_W-1:0] limit;
  logic [    POS_W-1:0] seg_start;
  logic [    POS_W-1:0] seg_stop;
  logic [          2:0] rows;
  logic [          1:0] cols;
  logic [ REPAIR_W-1:0] subst_bits;
  logic [ REPAIR_W-1:0] collect;
  logic [CHAIN_LAT-1:0] shift_pipe;
  logic                 starting;  // a SHIFT or REPLACE begins its rotation

  assign rotation_on  = u_chain_ctrl.rotating_r;
  assign ctrl_host    = u_chain_ctrl.host_r;
  assign ctrl_closing = u_chain_ctrl.closing_r;
  assign ctrl_subst   = u_chain_ctrl.subst_r;
  assign pending      = u_chain_ctrl.pending_r;
  assign at           = u_chain_ctrl.at_r;
  assign target_valid = u_chain_ctrl.target_valid_r;
  assign issued       = u_chain_ctrl.issued_r;
  assign done         = u_chain_ctrl.done_r;
  assign limit        = u_chain_ctrl.limit_r;
  assign seg_start    = u_chain_ctrl.start_r;
  assign seg_stop     = u_chain_ctrl.stop_r;
  assign rows         = u_chain_ctrl.rows_r;
  assign cols         = u_chain_ctrl.cols_r;
  assign subst_bits   = u_chain_ctrl.subst_bits_r;
  assign collect      = u_chain_ctrl.collect_r;
  assign shift_pipe   = u_chain_ctrl.shift_pipe_r;
  assign starting     = u_chain_ctrl.host_rotate;

  // Place of a target, past the last segment for numbers past the instances
  function automatic logic [POS_W-1:0] start_of(input logic [INST_W-1:0] inst);
    return POS_W'((32'(inst) < NUM_INST) ? first_of(32'(inst)) : CHAIN_LEN);
  endfunction

  function automatic logic [POS_W-1:0] stop_of(input logic [INST_W-1:0] inst);
    return POS_W'((32'(inst) < NUM_INST) ? first_of(32'(inst)) + bits_of(32'(inst)) : CHAIN_LEN);
  endfunction

  function automatic logic [POS_W-1:0] reach_of(input logic [INST_W-1:0] inst);
    int unsigned reach = 32'(stop_of(inst)) + CHAIN_LAT;
    return POS_W'((reach < ROTATION) ? reach : ROTATION);
  endfunction

  // TRACKED BITS
  // A tracked chain position holds the model bit while idle. During a
  // rotation its bit moves down by one per shift, leaves through the
  // controller and comes back from the top, carrying the value that the
  // rotation leaves there: the same bit, or the substituted word's bit when
  // its instance is the target. The proof tracks one position of any value,
  // the bench every position.
`ifdef FORMAL
  localparam int unsigned TRACKS = 1;

  logic [POS_W-1:0] any_pos_r;  // free initial value, never changes

  always_ff @(posedge i_clk) any_pos_r <= any_pos_r;

  always_comb assume (32'(any_pos_r) < CHAIN_LEN);
`else
  localparam int unsigned TRACKS = CHAIN_LEN;
`endif

  logic [TRACKS-1:0][POS_W-1:0] pos;
  logic [TRACKS-1:0]            model_r;  // segment bit while idle
  logic [TRACKS-1:0]            subst_on_r;  // the rotation substitutes the bit
  logic [TRACKS-1:0]            subst_bit_r;
  logic [TRACKS-1:0]            final_bit;  // bit that the rotation leaves
  logic [TRACKS-1:0]            applied_bit_r;  // wrapper's applied bit
  logic [TRACKS-1:0]            take_merged;
  logic [TRACKS-1:0]            source_bit;
  logic [TRACKS-1:0]            gone;
  logic [TRACKS-1:0][POS_W-1:0] place;
  logic [TRACKS-1:0]            expected;
  logic [TRACKS-1:0]            place_ok;
  logic [TRACKS-1:0]            applied_ok;
  logic [TRACKS-1:0]            window_ok;
  logic [TRACKS-1:0]            collected_ok;
  logic [TRACKS-1:0]            subst_ok;
  logic [TRACKS-1:0]            collect_ok;
  logic [TRACKS-1:0]            loaded_ok;

  for (genvar t = 0; t < TRACKS; t++) begin : g_track
    int unsigned             inst;
    int unsigned             word_bit;
    logic                    target_here;
    logic        [POS_W-1:0] first_take;

`ifdef FORMAL
    assign pos[t] = any_pos_r;
`else
    assign pos[t] = POS_W'(t);
`endif

    always_comb begin
      inst = inst_at(32'(pos[t]));
      word_bit = word_bit_at(32'(pos[t]));

      // Capture source by the segment rule
      take_merged[t] = due_cmd.use_analysis && ra_valid_r[inst] &&
                       ((ra_verdict_r[inst] == RA_CLEAN) || (ra_verdict_r[inst] == RA_REPAIRABLE));
      source_bit[t] = take_merged[t] ? ra_word_r[inst][word_bit] : applied_r[inst][word_bit];

      final_bit[t] = subst_on_r[t] ? subst_bit_r[t] : model_r[t];
      gone[t] = (shifts_r > pos[t]);
      place[t] = gone[t] ? POS_W'(32'(pos[t]) + ROTATION - 32'(shifts_r)) : (pos[t] - shifts_r);
      expected[t] = gone[t] ? final_bit[t] : model_r[t];
      place_ok[t] = (32'(place[t]) < ROTATION) && (loop[place[t]] == expected[t]);

      applied_ok[t] = (applied_r[inst][word_bit] == applied_bit_r[t]);
      window_ok[t] = (32'(rot_target_r) != inst) || (window[word_bit] == model_r[t]);
      collected_ok[t] = (32'(rot_target_r) != inst) || (fuse_collected[word_bit] == model_r[t]);

      // Invariants: the word bit waiting to be substituted, the bit in the
      // collect register after it left, and the window after a SHIFT took it.
      target_here = rotation_on && (32'(rot_target_r) == inst);
      first_take = (issued > seg_start) ? issued : seg_start;
      subst_ok[t] = (!(target_here && ctrl_subst && (ctrl_host || went_r)) || subst_on_r[t])
                 && (!subst_on_r[t] || (rot_r && (rot_host_r ?
                     (rot_replace_r && (32'(rot_target_r) == inst)) :
                     (went_r && subst_r && (32'(rot_target_r) >= inst)))))
                 && (!(rotation_on && subst_on_r[t]) || target_here || (issued > pos[t]))
                 && (!(target_here && subst_on_r[t] && (issued <= pos[t]))
                     || (subst_bits[32'(pos[t])-32'(first_take)] == subst_bit_r[t]));
      collect_ok[t] = !(rotation_on && (pos[t] < done) && (32'(done) <= 32'(pos[t]) + REPAIR_W))
                   || (collect[REPAIR_W-32'(done)+32'(pos[t])] == model_r[t]);
      loaded_ok[t] = !(target_here && ctrl_host && !ctrl_subst && !pending && !at)
                  || (window[word_bit] == model_r[t]);
    end

    // A capture or clear given before a fuse open may still reach the
    // segments after it, so the substitution is kept apart from the model.
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        model_r[t]     <= 1'b0;
        subst_on_r[t]  <= 1'b0;
        subst_bit_r[t] <= 1'b0;
      end else begin
        if (due_cmd.capture) begin
          model_r[t] <= source_bit[t];
        end else if (due_cmd.clear) begin
          model_r[t] <= 1'b0;
        end else if (rot_end) begin
          model_r[t] <= final_bit[t];
        end

        if (chain_replace && (32'(chain_inst) == inst)) begin
          subst_on_r[t]  <= 1'b1;
          subst_bit_r[t] <= window[word_bit];
        end else if (fuse_go && subst_r && (32'(fuse_target) == inst)) begin
          subst_on_r[t]  <= 1'b1;
          subst_bit_r[t] <= fuse_word[word_bit];
        end else if (host_rotate || fuse_open || rot_end) begin
          subst_on_r[t] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!por_n) begin
        applied_bit_r[t] <= 1'b0;
      end else if (due_cmd.update) begin
        applied_bit_r[t] <= model_r[t];
      end
    end
  end

  // STATUS GHOST
  // CHAIN_STATUS valid, captured and window as the specification sets and
  // clears them. The controller may take a command one cycle after it is
  // asked, so the flags are compared once nothing is owed or starting.
  logic valid_r;
  logic captured_r;
  logic window_valid_r;
  logic status_settled;
  logic window_status;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r        <= 1'b0;
      captured_r     <= 1'b0;
      window_valid_r <= 1'b0;
    end else begin
      if (fuse_clear) begin
        valid_r <= 1'b0;
      end else if (asked.capture || fuse_update) begin
        valid_r <= 1'b1;
      end

      if (asked.capture) begin
        captured_r <= 1'b1;
      end else if (asked.update || fuse_clear) begin
        captured_r <= 1'b0;
      end

      if (host_rotate || chain_inst_write || (chain_window_write != '0) || asked.capture ||
          fuse_clear || (fuse_go && subst_r)) begin
        window_valid_r <= 1'b0;
      end else if (host_end) begin
        window_valid_r <= window_target;
      end
    end
  end

  assign status_settled = (owed_cmd_r == '0) && !starting;
  assign window_status  = host_end ? window_target : window_valid_r;  // set as busy falls

  // UPDATE written while the contents are invalid, in the cycle in which the
  // repair controller performs it from its request register
  logic     update_invalid;
  reg_req_t performed;

  assign performed = u_repair_ctrl.req_r;
  assign update_invalid = performed.valid && performed.write && (performed.addr == ADDR_CHAIN_CTRL)
                       && (performed.wdata[3:0] == 4'(1 << CHAIN_UPDATE)) && !valid_r;

  // BUSY BOUNDS
  // Busy cycles of a host or hand-over command, from the cycle after it is
  // accepted, and the cycles in which a fuse rotation owes an answer.
  logic [BUSY_W-1:0] busy_cycles_r;
  logic [BUSY_W-1:0] busy_limit_r;
  logic              host_op_r;
  logic [BUSY_W-1:0] fuse_cycles_r;
  logic              fuse_work;

  assign fuse_work = fuse_open || fuse_go || fuse_close || (rot_fuse_r && owed_r && !fuse_at);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_cycles_r <= '0;
      busy_limit_r  <= '0;
      host_op_r     <= 1'b0;
      fuse_cycles_r <= '0;
    end else begin
      if (host_command) begin
        busy_cycles_r <= '0;
        busy_limit_r  <= BUSY_W'(host_rotate ? ROTATION_LIMIT : COMMAND_LIMIT);
        host_op_r     <= 1'b1;
      end else if (!chain_busy) begin
        host_op_r <= 1'b0;
      end else if (host_op_r && (busy_cycles_r != '1)) begin
        busy_cycles_r <= busy_cycles_r + 1'b1;
      end

      if (fuse_open) begin
        fuse_cycles_r <= BUSY_W'(1);
      end else if (fuse_work && (fuse_cycles_r != '1)) begin
        fuse_cycles_r <= fuse_cycles_r + 1'b1;
      end
    end
  end

  // WINDOW GHOST
  // The window changes only by a host write or by a SHIFT of an instance.
  repair_word_t window_q_r;
  logic         window_free_r;

  always_ff @(posedge i_clk) begin
    window_q_r <= window;
    window_free_r <= !rst_n || (chain_window_write != '0) ||
                     (rot_r && rot_host_r && !rot_replace_r && window_target);
  end

  // INVARIANTS
  // The controller's shift counts follow the ghost's, its target registers
  // hold the target's place, a fuse rotation pauses only at its limit, and
  // the busy and work counts follow the shifts issued so far.
  logic [         1:0] in_pipe;  // shifts on their way to the segments
  logic [   POS_W-1:0] limit_expected;
  logic                pending_expected;
  logic                place_ok_state;
  logic                rotation_ok;
  logic                idle_ok;
  logic                environment_ok;
  logic [REPAIR_W-1:0] target_fields;

  always_comb begin
    in_pipe = '0;
    for (int unsigned k = 0; k < CHAIN_LAT; k++) in_pipe += 2'(shift_pipe[k]);

    if (ctrl_host || closing_r) limit_expected = POS_W'(ROTATION);
    else if (!went_r) limit_expected = '0;
    else if (subst_r) limit_expected = stop_of(rot_target_r);
    else limit_expected = reach_of(rot_target_r);

    pending_expected = (ctrl_host || (owed_r && !closing_r)) &&
                       (ctrl_subst ? (issued < limit) : (done < seg_stop));

    if (ctrl_host || went_r) begin
      place_ok_state = (seg_start == start_of(rot_target_r)) && (seg_stop == stop_of(rot_target_r))
          && (ctrl_subst == (ctrl_host ? rot_replace_r : subst_r)) && (target_valid == window_target
          ) && (32'(rows) == (window_target ? rows_of(32'(rot_target_r)) : 0)) &&
          (32'(cols) == (window_target ? cols_of(32'(rot_target_r)) : 0));
    end else begin
      place_ok_state = (seg_start == '0) && (seg_stop == '0) && !ctrl_subst;
    end

    target_fields = fields_of(32'(rot_target_r));

    rotation_ok = !rotation_on || (rot_r && (ctrl_host == rot_host_r) && (done == shifts_r)
               && (issued == done + POS_W'(in_pipe)) && (issued <= limit)
               && (limit == limit_expected) && (ctrl_closing == (ctrl_host || closing_r))
               && place_ok_state && (pending == pending_expected)
               && (ctrl_host || owed_r || (issued == limit))
               && (ctrl_host || !owed_r || closing_r || pending || at)
               && (!ctrl_host || (host_op_r && (32'(busy_limit_r) == ROTATION_LIMIT) &&
                   ((32'(issued) < ROTATION) ?
                    ((busy_cycles_r <= BUSY_W'(issued)) &&
                     (32'(in_pipe) == ((32'(issued) < CHAIN_LAT) ? 32'(issued) : CHAIN_LAT))) :
                    (32'(busy_cycles_r) <= 32'(done) + CHAIN_LAT))))
               && (ctrl_host || ((32'(issued) < ROTATION) ?
                   (32'(fuse_cycles_r) <= 32'(issued) + 1) :
                   (32'(fuse_cycles_r) <= 32'(issued) + 1 + 32'(done) + CHAIN_LAT - ROTATION
                                          + 32'(closing_r))))
               && (!(ctrl_host && !ctrl_subst && window_target && !pending && !at)
                   || ((window & ~target_fields) == '0)));

    idle_ok = rotation_on || ((issued == '0) && (done == '0) && !pending
                           && (rot_r ? (rot_host_r && ((32'(shifts_r) == ROTATION) ||
                                                       (starting && (shifts_r == '0)))) :
                                       (shifts_r == '0)));

    environment_ok = (rot_fuse_r == (rot_r && !rot_host_r)) && (!rot_fuse_r || fuse_busy_r)
                  && (rot_fuse_r || !owed_r)
                  && (!rot_fuse_r || !went_r || (last_target_r == rot_target_r))
                  && !(run_r && (fuse_busy_r || rot_r)) && !(fuse_busy_r && rot_r && rot_host_r);
    for (int unsigned k = 0; k < CHAIN_LAT; k++) begin
      environment_ok = environment_ok && (shift_pipe[k] == cmd_pipe_r[k].shift);
    end
  end

  // The repair controller's pass state in a transparent run. The pass start is
  // seen with the rise of the busy flag. After it the run is marked
  // transparent and its analysis result is cleared, and no seal is allowed
  // once a group may end.
  logic transparent_ok;

  assign transparent_ok = !trans_run_r || (!retest_run_r && (u_repair_ctrl.run_busy_q_r == run_q_r)
      && ((pass_age_r == '0) ? (run_r && !run_q_r) : (u_repair_ctrl.trans_pass_r
      && !u_repair_ctrl.valid_r && ((pass_age_r == 2'd1) || !u_repair_ctrl.seal_allowed_r))));

  logic [9:0] commands;  // inputs of the chain controller

  assign commands = {
    chain_capture,
    chain_shift,
    chain_replace,
    chain_update,
    fuse_clear,
    fuse_capture,
    fuse_update,
    fuse_open,
    fuse_go,
    fuse_close
  };

  // Activity seen by the bench
  assign o_events = {
    rst_n && grp_end && (grp_mask != '0) && trans_run_r,
    rst_n && (seal != '0),
    rst_n && chain_update && run_r,
    rst_n && fuse_closed && subst_r && went_r,
    rst_n && collect_end,
    rst_n && host_end && rot_replace_r && window_target
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.

  // Every chain bit where its rotation has taken it, and the segments,
  // substituted or not, unchanged by a whole rotation.
  a_bits_in_place_f :
  assert property (@(posedge i_clk) !rst_n || (place_ok == '1));

  a_shift_in_rotation_f :
  assert property (@(posedge i_clk) !rst_n || !due_cmd.shift || (rot_r && (32'(shifts_r) < ROTATION)));

  a_rotation_whole_f :
  assert property (@(posedge i_clk) !rst_n || !rot_end || (32'(shifts_r) == ROTATION));

  a_fuse_closed_asked_f :
  assert property (@(posedge i_clk) !rst_n || !fuse_closed || (rot_fuse_r && closing_r && owed_r));

  a_fuse_at_asked_f :
  assert property (@(posedge i_clk) !rst_n || !fuse_at || (rot_fuse_r && !closing_r && owed_r));

  // Commands at every segment exactly CHAIN_LAT cycles after they are given,
  // updates in the same cycle everywhere, and applied words from the model.
  a_commands_asked_f :
  assert property (@(posedge i_clk) !rst_n || asked_ok);

  a_commands_due_f :
  assert property (@(posedge i_clk) !rst_n || (seg_cmd == {NUM_INST{due_cmd}}));

  a_update_together_f :
  assert property (@(posedge i_clk) !rst_n || (seg_update == {NUM_INST{due_cmd.update}}));

  a_applied_model_f :
  assert property (@(posedge i_clk) !por_n || (applied_ok == '1));

  a_absent_fields_f :
  assert property (@(posedge i_clk) !rst_n || (absent_ok == '1));

  // SHIFT and PROGRAM collect the expanded segment
  a_shift_window_f :
  assert property (@(posedge i_clk) !rst_n || !collect_end || ((window_ok == '1) &&
    ((window & ~fields_of(
      32'(rot_target_r)
  )) == '0) && window_valid));

  a_window_held_f :
  assert property (@(posedge i_clk) !rst_n || window_free_r || (window == window_q_r));

  a_fuse_collect_f :
  assert property (@(posedge i_clk) !rst_n || !fuse_at || subst_r || ((collected_ok == '1) &&
    ((fuse_collected & ~fields_of(
      32'(rot_target_r)
  )) == '0)));

  // Valid state, and UPDATE only on valid contents
  a_status_model_f :
  assert property (@(posedge i_clk) !rst_n || !status_settled || ((valid == valid_r) &&
    (captured == captured_r) && (window_valid == window_status)));

  a_update_valid_f :
  assert property (@(posedge i_clk) !rst_n || !chain_update || valid_r);

  a_update_refused_f :
  assert property (@(posedge i_clk) !rst_n || !update_invalid
    || (u_repair_ctrl.rsp_nxt.err && !u_repair_ctrl.chain_cmd_accept));

  // One command at a time, none during a rotation
  a_one_command_f :
  assert property (@(posedge i_clk) !rst_n || ((commands & (commands - 1'b1)) == '0));

  a_idle_for_command_f :
  assert property (@(posedge i_clk) !rst_n || !(host_command || fuse_open) || !rot_r || rot_end);

  // Busy until every segment has acted, and within the bounds
  a_busy_covers_f :
  assert property (@(posedge i_clk) !rst_n || chain_busy || fuse_busy_r || (due_cmd == '0));

  a_busy_bounded_f :
  assert property (@(posedge i_clk) !rst_n || !(host_op_r && chain_busy) || (busy_cycles_r < busy_limit_r));

  a_fuse_rotation_bounded_f :
  assert property (@(posedge i_clk) !rst_n || (32'(fuse_cycles_r) <= ROTATION_LIMIT));

  // A transparent run seals no group and leaves RA_STATUS.valid at 0 until
  // the next START
  a_transparent_no_result_f :
  assert property (@(posedge i_clk) !rst_n || !trans_run_r || ((seal == '0) && !ra_valid_out));

  // Invariants
  a_rotation_state_f :
  assert property (@(posedge i_clk) !rst_n || (rotation_ok && idle_ok && environment_ok));

  a_transparent_state_f :
  assert property (@(posedge i_clk) !rst_n || transparent_ok);

  a_bit_state_f :
  assert property (@(posedge i_clk) !rst_n || ((subst_ok & collect_ok & loaded_ok) == '1));

`ifdef FORMAL
  // Reset, power-on reset included, in the first step
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!por_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_bits_in_place :
  assert property (@(posedge i_clk) disable iff (!rst_n) place_ok == '1);

  a_shift_in_rotation :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    due_cmd.shift |-> rot_r && 32'(shifts_r) < ROTATION);

  a_rotation_whole :
  assert property (@(posedge i_clk) disable iff (!rst_n) rot_end |-> 32'(shifts_r) == ROTATION);

  a_fuse_closed_asked :
  assert property (@(posedge i_clk) disable iff (!rst_n) fuse_closed |-> rot_fuse_r && closing_r && owed_r);

  a_fuse_at_asked :
  assert property (@(posedge i_clk) disable iff (!rst_n) fuse_at |-> rot_fuse_r && !closing_r && owed_r);

  a_commands_asked :
  assert property (@(posedge i_clk) disable iff (!rst_n) asked_ok);

  a_commands_due :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    root_cmd != '0 |-> ##CHAIN_LAT seg_cmd == {NUM_INST{$past(
      root_cmd, CHAIN_LAT
  )}});

  a_commands_only_due :
  assert property (@(posedge i_clk) disable iff (!rst_n) seg_cmd == {NUM_INST{due_cmd}});

  a_update_together :
  assert property (@(posedge i_clk) disable iff (!rst_n) seg_update == {NUM_INST{due_cmd.update}});

  a_applied_model :
  assert property (@(posedge i_clk) disable iff (!por_n) applied_ok == '1);

  a_absent_fields :
  assert property (@(posedge i_clk) disable iff (!rst_n) absent_ok == '1);

  a_shift_window :
  assert property (@(posedge i_clk) disable iff (!rst_n) collect_end |-> window_ok == '1
    && (window & ~fields_of(
      32'(rot_target_r)
  )) == '0 && window_valid);

  a_window_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) !window_free_r |-> window == window_q_r);

  a_fuse_collect :
  assert property (@(posedge i_clk) disable iff (!rst_n) fuse_at && !subst_r |-> collected_ok == '1
    && (fuse_collected & ~fields_of(
      32'(rot_target_r)
  )) == '0);

  a_status_model :
  assert property (@(posedge i_clk) disable iff (!rst_n) status_settled |-> valid == valid_r
    && captured == captured_r && window_valid == window_status);

  a_update_valid :
  assert property (@(posedge i_clk) disable iff (!rst_n) chain_update |-> valid_r);

  a_update_refused :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    update_invalid |-> u_repair_ctrl.rsp_nxt.err && !u_repair_ctrl.chain_cmd_accept);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(commands));

  a_idle_for_command :
  assert property (@(posedge i_clk) disable iff (!rst_n) host_command || fuse_open |-> !rot_r || rot_end);

  a_busy_covers :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    !chain_busy && !fuse_busy_r |-> due_cmd == '0);

  a_busy_bounded :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    host_op_r && chain_busy |-> busy_cycles_r < busy_limit_r);

  a_fuse_rotation_bounded :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(fuse_cycles_r) <= ROTATION_LIMIT);

  a_transparent_no_result :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    trans_run_r |-> seal == '0 && !ra_valid_out);

  a_rotation_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) rotation_ok && idle_ok && environment_ok);

  a_transparent_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) transparent_ok);

  a_bit_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) (subst_ok & collect_ok & loaded_ok) == '1);
`endif

endmodule
